Interface
=========

Vilaine-DFPU executes IEEE 754-2008 decimal64 and decimal128 arithmetic in the DPD and BID encodings for one core. The core dispatches decoded operations in program order on an operation lane and a memory lane. The unit reads its own register file of 32 registers of 128 bits, reports each completion to the core, and changes its registers and status register only when the core commits the operation's tag. Everything seen at the ports of ``vdf_top`` is specified here, enough to verify the block from.

The unit has one clock, ``i_clk``, and one synchronous active-low reset, ``i_rst_n``. Every signal is sampled at the rising edge.

The block is timed at 384 MHz (2,604 ps) with every input, ``i_rst_n`` included, arriving at most 30% of the period after the rising edge and held at least 5% of the period after it, and with every output valid at most 70% of the period after the edge and read by logic with a delay of at least 5% of the period. The delays count from a reference edge that the block's flops see 150 ps later at the slow corner and 60 ps later at the fast corner, and the integrator must meet them at every port. The block's own clock tree balances its partitions, so its insertion delay from ``i_clk`` to the flops is set by the deepest partition tree, whose midpoint lies about 350 ps after its clock pin at the slow corner (vdf_mul_glue). The integrator's clock tree must balance that insertion delay, as for any block with a tree of its own, so that the reference edge keeps its place relative to the flops.

Tags and order
--------------

The core assigns 7-bit tags in program order modulo 128 and keeps fewer than 64 in flight. A tag is in flight from its dispatch until its commit, and a store's tag until the load-store unit takes its data. Every tag in flight, the last committed tag and a flush tag lie within one window of 64 consecutive tags. Tag ``a`` is older than tag ``b`` when bit 6 of ``a - b`` (modulo 128) is set. Every rule below that says older or younger uses this comparison.

Ports
-----

.. list-table:: Clock, reset and operation lane
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_op_valid``
     - in
     - 1
     - an operation is offered
   * - ``o_op_ready``
     - out
     - 1
     - the operation is accepted when valid and ready are both high
   * - ``i_op_opcode``
     - in
     - 6
     - opcode (see Operations)
   * - ``i_op_format``
     - in
     - 3
     - format (see Formats)
   * - ``i_op_round``
     - in
     - 3
     - rounding direction or dynamic
   * - ``i_op_src_a``, ``i_op_src_b``, ``i_op_src_c``
     - in
     - 5 each
     - source registers
   * - ``i_op_dst``
     - in
     - 5
     - destination register
   * - ``i_op_tag``
     - in
     - 7
     - instruction tag
   * - ``i_op_int``
     - in
     - 64
     - integer operand from the integer register file

.. list-table:: Memory lane, load data and store data
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_mem_valid``
     - in
     - 1
     - a load or store is offered
   * - ``o_mem_ready``
     - out
     - 1
     - accepted when valid and ready are both high
   * - ``i_mem_store``
     - in
     - 1
     - 1 for a store, 0 for a load
   * - ``i_mem_wide``
     - in
     - 1
     - 1 for 128 bits, 0 for 64 bits
   * - ``i_mem_reg``
     - in
     - 5
     - register loaded, or register stored
   * - ``i_mem_tag``
     - in
     - 7
     - instruction tag
   * - ``i_ld_valid``
     - in
     - 1
     - load data is delivered (always accepted)
   * - ``i_ld_tag``
     - in
     - 7
     - tag of the load
   * - ``i_ld_data``
     - in
     - 128
     - load data, bits 63:0 for a 64-bit load
   * - ``o_st_valid``
     - out
     - 1
     - committed store data is offered
   * - ``i_st_ready``
     - in
     - 1
     - the load-store unit takes it when valid and ready are both high
   * - ``o_st_tag``
     - out
     - 7
     - tag of the store
   * - ``o_st_wide``
     - out
     - 1
     - 128-bit store
   * - ``o_st_data``
     - out
     - 128
     - store data, with bits 127:64 zero for a 64-bit store

.. list-table:: Completion, commit, flush and trap
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``o_opc_valid``
     - out
     - 1
     - an operation completes
   * - ``o_opc_tag``
     - out
     - 7
     - its tag
   * - ``o_opc_trap``
     - out
     - 1
     - it will trap when committed
   * - ``o_opc_cause``
     - out
     - 4
     - trap cause, zero when it does not trap
   * - ``o_opc_int``
     - out
     - 64
     - integer result of compare, to-integer conversion, conversion to binary64 and status read, also when the operation traps, and zero for other operations
   * - ``o_ldc_valid``
     - out
     - 1
     - a load completes
   * - ``o_ldc_tag``
     - out
     - 7
     - its tag
   * - ``i_cmt_valid``
     - in
     - 2
     - commit lanes, lane 0 the older
   * - ``i_cmt_tag``
     - in
     - 2 x 7
     - committed tags
   * - ``i_flush_valid``
     - in
     - 1
     - flush every operation younger than the flush tag
   * - ``i_flush_tag``
     - in
     - 7
     - flush tag, itself kept
   * - ``o_trap_valid``
     - out
     - 1
     - a trapping operation was committed in the previous cycle
   * - ``o_trap_tag``
     - out
     - 7
     - its tag
   * - ``o_trap_cause``
     - out
     - 4
     - its cause

Every output is driven from a register. The ready and valid outputs are also gated by ``i_rst_n``, and ``o_opc_int`` is cleared by one gate for operations without an integer result. The other outputs of a lane carry a value only in a cycle in which its valid output is high, and are undefined in every other cycle, from reset on.

An offer on either lane may be withdrawn before it is accepted. Fields that an operation does not use are ignored (``i_op_int`` of an add, ``i_op_src_b`` of a one-source operation), but an undefined format or rounding encoding still makes the operation illegal.

Formats and rounding directions
-------------------------------

.. list-table:: Format field
   :header-rows: 1

   * - Value
     - Format
   * - 0
     - decimal64, DPD
   * - 1
     - decimal64, BID
   * - 2
     - decimal128, DPD
   * - 3
     - decimal128, BID
   * - 4 to 7
     - undefined

.. list-table:: Rounding field
   :header-rows: 1

   * - Value
     - Direction
   * - 0
     - roundTiesToEven
   * - 1
     - roundTiesToAway
   * - 2
     - roundTowardPositive
   * - 3
     - roundTowardNegative
   * - 4
     - roundTowardZero
   * - 5, 6
     - undefined
   * - 7
     - dynamic, the status-register field at issue

The format applies to every decimal source and to the result, except where the opcode names the other side of a conversion. Decimal64 operands occupy bits 63:0 of a register, and bits 127:64 are ignored on read. Every decimal64 result and every 64-bit load writes zeros to bits 127:64.

Registers hold any 128-bit image. Every bit pattern of a source is read as IEEE 754-2008 section 3.5 requires. Non-canonical DPD declets are decoded by the standard's table. A BID coefficient above 10^p-1 reads as zero. In decimal128 this includes every coefficient of the form whose combination field starts with 11, while in decimal64 that form carries the canonical coefficients from 2^53 to 10^16-1. A NaN payload above 10^(p-1)-1 reads as zero. Bits of an infinity outside the sign and combination field are ignored. Every result written by the unit is canonical in its destination format, with its NaN payload in the trailing significand and every other bit after the NaN or infinity marker zero.

Operations
----------

.. list-table::
   :header-rows: 1
   :widths: 8 18 14 60

   * - Opcode
     - Operation
     - Sources
     - Result
   * - 00
     - add
     - a, b
     - a + b
   * - 01
     - subtract
     - a, b
     - a - b
   * - 02
     - multiply
     - a, b
     - a * b
   * - 03
     - fused multiply-add
     - a, b, c
     - a * b + c with one rounding
   * - 04
     - divide
     - a, b
     - a / b
   * - 05
     - square root
     - a
     - squareRoot(a)
   * - 06
     - remainder
     - a, b
     - remainder(a, b) of the standard, quotient rounded to nearest even
   * - 08
     - quiet compare
     - a, b
     - integer result (see Compare)
   * - 09
     - signaling compare
     - a, b
     - integer result, invalid on any NaN
   * - 0A
     - minimum
     - a, b
     - minNum(a, b)
   * - 0B
     - maximum
     - a, b
     - maxNum(a, b)
   * - 0C
     - quantize
     - a, b
     - a with the exponent of b
   * - 0D
     - rescale
     - a
     - a with the exponent given by ``i_op_int`` as a signed integer
   * - 0E
     - round to integral
     - a
     - roundToIntegral in the operation's direction, no inexact flag
   * - 0F
     - round to integral exact
     - a
     - the same, with the inexact flag
   * - 10, 11, 12
     - copy, negate, abs
     - a
     - a with its sign kept, inverted or cleared
   * - 18, 19, 1A, 1B
     - exp, ln, log10, 10^x
     - a
     - faithful elementary functions (see Elementary functions)
   * - 20 to 23
     - convert to decimal64 DPD, decimal64 BID, decimal128 DPD, decimal128 BID
     - a
     - a converted from the format field's format
   * - 24, 25
     - convert from signed, unsigned 64-bit integer
     - ``i_op_int``
     - exact or rounded decimal with exponent 0
   * - 26, 27
     - convert to signed, unsigned 64-bit integer
     - a
     - integer result, rounded in the operation's direction
   * - 28
     - convert from packed decimal
     - a (low), b (high)
     - decimal with exponent 0
   * - 29, 2A
     - convert to packed decimal, low and high register
     - a
     - packed digits of the coefficient (see Packed decimal)
   * - 2C
     - convert from binary64
     - ``i_op_int``
     - decimal64, correctly rounded (see Binary64 conversions)
   * - 2D
     - convert to binary64
     - a
     - integer result, the binary64 image, correctly rounded
   * - 30
     - read status register
     - none
     - integer result, the status register
   * - 31
     - write status register
     - ``i_op_int``
     - new status register, written at commit

Every other opcode is undefined. An operation with an undefined opcode, format or rounding encoding, a binary64 conversion with a decimal128 format, or a status write whose rounding-mode field is above 4, completes as an illegal operation, which traps with cause 7, returns zero as its integer result and writes nothing.

Arithmetic follows IEEE 754-2008 with the following choices.

* Tininess is detected before rounding. The underflow flag is raised for a tiny inexact result, and the underflow trap is taken for a tiny result whether exact or not. Minimum, maximum, copy, negate, abs, quantize, rescale, round to integral and the integer and packed conversions return no tiny result.
* The exact result of an operation is delivered with the exponent closest to its preferred exponent (section 5 of the standard). An inexact result has p digits unless it is subnormal or its exponent is fixed (quantize, rescale, round to integral). A result whose exponent would exceed the largest is clamped by padding its coefficient with zeros where that is exact.
* An exact zero sum or difference of operands of opposite sign is +0, and -0 under roundTowardNegative. A sum of two zeros of the same sign keeps that sign.
* The invalid-operation result is a quiet NaN with sign 0 and payload 0.
* When NaNs are among the sources, the result is the first signaling NaN in the order a, b, c, quieted, and otherwise the first quiet NaN in that order, with its sign and its payload trimmed to the low p-1 digits of the destination format. A signaling NaN source raises invalid.
* Copy, negate and abs change only the sign, raise no flag and keep a signaling NaN signaling, but their result is canonical.
* minNum and maxNum return the number when one source is a quiet NaN. Of two numerically equal sources, minimum returns the one first in the standard's totalOrder and maximum the other.
* Quantize and rescale raise invalid when the target exponent is outside the format's range of exponents (decimal64 -398 to 369, decimal128 -6176 to 6111) or when the result would need more than p digits. They raise inexact when digits are dropped, and never overflow or underflow. Quantize with both sources infinite returns a, and with exactly one infinite raises invalid. Rescale of an infinity is invalid. A NaN source follows the NaN rule whatever the target exponent.
* Round to integral gives exponent max(e, 0) and never underflows.
* The preferred exponent of a product is the sum of the operands' exponents, of an FMA the smaller of that sum and the addend's exponent, of a quotient the dividend's exponent less the divisor's, and of a square root the operand's exponent halved and rounded toward negative infinity.
* Remainder returns x - n*y, where n is the integer nearest x/y with ties to even. It is exact, its preferred exponent is the smaller of the two operands' exponents, and a zero remainder has the sign of x. The remainder of an infinity or by a zero is invalid, and remainder(x, infinity) of a finite x is x.
* The square root of -0 is -0, and of any other negative operand is invalid. Division of a finite nonzero number by zero raises division by zero and returns an infinity with the exclusive-or of the signs. 0/0 and infinity/infinity are invalid.
* When no source is a NaN, a product of zero and infinity is invalid, in a multiply and in an FMA, and so is an FMA that adds infinities of opposite sign.

Elementary functions
~~~~~~~~~~~~~~~~~~~~

Exp, ln, log10 and 10^x return a faithful result. Let x be the exact value of the function. The result is x rounded in the operation's direction, or x rounded toward negative infinity, or x rounded toward positive infinity, each under the rules of this manual, and the flags are those of the same rounding. Under roundTiesToEven the result is the correctly rounded one for at least 99.9% of arguments. Every inexact result raises inexact.

The following results are exact and raise no flag. Exp of a zero and 10^x of a zero are 1. Ln of 1 is +0. Log10 of 10^n and 10^x of an integer n are exact whenever the result is representable. An exact result takes the exponent closest to 0 that its coefficient allows (1 with exponent 0, 10^20 in decimal64 as 1000000000000000 with exponent 5, 10^-3 as 1 with exponent -3).

.. list-table:: Special arguments
   :header-rows: 1

   * - Argument
     - exp, 10^x
     - ln, log10
   * - +infinity
     - +infinity
     - +infinity
   * - -infinity
     - +0
     - invalid
   * - +0 or -0
     - 1
     - -infinity, division by zero
   * - below zero
     - rounded result
     - invalid

A zero result of exp or 10^x that underflows has the smallest exponent of the format. NaN arguments follow the NaN rule above.

Compare
~~~~~~~

The integer result of a compare has one bit set: bit 0 less, bit 1 equal, bit 2 greater, bit 3 unordered, with a and b in that order. Zeros of either sign are equal, as are equal values of different exponents. The quiet compare raises invalid only for a signaling NaN, and the signaling compare for any NaN. A compare writes no register.

Conversions
~~~~~~~~~~~

The conversions between decimal formats and encodings round in the operation's direction when narrowing and raise the usual flags. Conversion to an integer rounds to an integral value in the operation's direction. A negative operand that rounds to zero gives 0 for both the signed and the unsigned conversion. A NaN, an infinity or a value outside the integer range raises invalid and returns 0x8000000000000000 for signed and 0 for unsigned, and an inexact conversion raises inexact. Conversion from an integer gives exponent 0 and rounds to p digits where needed.

Binary64 conversions
~~~~~~~~~~~~~~~~~~~~

Opcode 2C converts the binary64 image in ``i_op_int`` to decimal64 and writes it to the destination, and opcode 2D converts the decimal64 operand a to binary64 and returns the image as the integer result of the report, writing no register. The binary64 image has the sign in bit 63, the biased exponent in bits 62:52 and the trailing significand in bits 51:0, of which bit 51 is the quiet bit of a NaN. The format field names the decimal side, decimal64 DPD or BID. With a decimal128 format either opcode is an illegal operation. Both conversions are correctly rounded in the operation's rounding direction, and their flags and traps follow the rules of this manual.

Every finite binary64 value lies inside the decimal64 normal range, so a conversion to decimal64 raises only inexact and invalid. An exact result takes the exponent closest to 0 that its coefficient allows, and an inexact one has 16 digits.

.. list-table:: Binary64 to decimal64
   :header-rows: 1

   * - Source
     - Result
     - Flags
   * - 0.5 (0x3FE0000000000000)
     - 5 with exponent -1
     - none
   * - 2^70 (0x4450000000000000)
     - 1180591620717411 with exponent 6 under roundTiesToEven
     - inexact
   * - 1E+20 (0x4415AF1D78B58C40)
     - 1000000000000000 with exponent 5
     - none
   * - +0 or -0
     - zero of the same sign with exponent 0
     - none
   * - infinity
     - infinity of the same sign
     - none
   * - quiet NaN
     - quiet NaN of the same sign, with payload bits 50:0 of the source as an integer when it is below 10^15, and payload 0 otherwise
     - none
   * - signaling NaN
     - the same quiet NaN
     - invalid

A conversion to binary64 rounds to 53 significant bits. Tininess is detected before rounding, so a nonzero value below 2^-1022 in magnitude is tiny, and a tiny result is rounded at 2^-1074 and can round to zero or to 2^-1022. A result whose magnitude after rounding to 53 bits with an unbounded exponent reaches 2^1024 overflows.

.. list-table:: Decimal64 to binary64
   :header-rows: 1

   * - Source
     - Result
     - Flags
   * - finite nonzero
     - correctly rounded binary64
     - inexact when rounded, underflow when tiny and inexact
   * - overflowing
     - infinity under roundTiesToEven and roundTiesToAway, and under a directed rounding toward the sign's infinity, otherwise the largest finite value (0x7FEFFFFFFFFFFFFF) with the sign
     - overflow, inexact
   * - zero of any exponent
     - zero of the same sign
     - none
   * - infinity
     - infinity of the same sign
     - none
   * - quiet NaN
     - quiet NaN of the same sign with exponent field all ones, bit 51 set and the decimal payload as an integer in bits 50:0
     - none
   * - signaling NaN
     - the same quiet NaN
     - invalid

A decimal payload is read as *Formats and rounding directions* states (a payload above 10^15-1 reads as zero), so every decimal64 payload fits the 51 bits. Examples under roundTiesToEven: 3E-324 gives 0x0000000000000001 with underflow and inexact, 8E-324 gives 0x0000000000000002, 2.225073858507201E-308 gives 0x000FFFFFFFFFFFFF with underflow and inexact, and under roundTowardPositive 0x0010000000000000, still with underflow because tininess is detected before rounding, 2.225073858507202E-308 gives 0x0010000000000001 with inexact only, and 1E+309 gives 0x7FF0000000000000 with overflow and inexact.

Packed decimal
~~~~~~~~~~~~~~

A packed value uses two registers. The low register holds 31 digits in bits 127:4, the least significant digit in bits 7:4, and the sign nibble in bits 3:0. The high register holds the three leading digits in bits 11:0 and zeros in bits 127:12. The sign nibbles A, C, E and F are positive and B and D are negative, and the unit writes C or D. From-packed reads a as the low and b as the high register and gives a value with exponent 0, rounded in the operation's direction when it has more digits than the format holds (decimal64 keeps 16). A digit nibble above 9, a sign nibble below A, or a nonzero bit above bit 11 of the high register is a data exception, which always traps with cause 6 and writes nothing. To-packed converts the coefficient and sign and ignores the exponent, so software quantizes first. A NaN or infinity to packed is an invalid operation. Unless the invalid trap is enabled, the low register then receives a positive packed zero (sign nibble C and 31 zero digits) and the high register receives zero. A zero operand converts with the sign nibble of its own sign.

Status register and traps
-------------------------

.. list-table:: Status register
   :header-rows: 1

   * - Bits
     - Field
     - Reset
   * - 4:0
     - sticky flags: invalid, divide by zero, overflow, underflow, inexact (bit 0 to bit 4)
     - 0
   * - 12:8
     - trap enables, in the flag order
     - 0
   * - 18:16
     - rounding direction for dynamic rounding (values 0 to 4)
     - 0
   * - 27:24
     - cause of the last trap
     - 0
   * - 38:32
     - tag of the last trap
     - 0
   * - other
     - reserved, read as zero, ignored on write
     - 0

.. list-table:: Trap causes
   :header-rows: 1

   * - Cause
     - Meaning
   * - 0
     - none
   * - 1
     - invalid operation
   * - 2
     - division by zero
   * - 3
     - overflow
   * - 4
     - underflow
   * - 5
     - inexact
   * - 6
     - data exception
   * - 7
     - illegal operation
   * - 8
     - datapath check

When a result completes, its flags are checked against the trap enables. An illegal operation, a data exception or a datapath check traps whatever the enables. When several causes apply, the first of them in the order 8, 7, 6, 1, 2, 3, 4, 5 is reported. The completion report carries the trap and cause. When a trapping operation is committed, the unit writes neither its destination nor its flags, records its cause and tag in the status register, and raises ``o_trap_valid`` with the tag and cause in the next cycle. The core must then flush with the tag of the trapping operation before it commits anything younger, because younger operations can have read its result.

A datapath check (see *Datapath check*) is committed in the same way as every other trap, and the cause field (bits 27:24) then holds 8, which ``include/vdf_regs.h`` names ``VDF_CAUSE_DATAPATH``. Because the trapping operation wrote nothing and the flush removed everything younger, the core can execute the operation again from the same sources. An error that comes back on every execution points to a permanent fault. The integer result on ``o_opc_int`` of an operation that reports cause 8 is undefined.

A status read returns the status register as it is once every older operation has committed. A status write replaces the status register at its commit. No operation issues while a status write is in flight, so every operation sees the architectural rounding direction and trap enables. A C header, ``include/vdf_regs.h``, gives these fields for software.

Datapath check
--------------

The add pipe and the multiplier check their coefficient arithmetic with residues modulo 9. Every operation that they compute on finite operands is checked before it can commit, and an operation that fails the check reports a trap with cause 8 instead of a wrong result. The elementary functions and the binary64 conversions take part through their borrowed multiplier passes, each of which is checked in the multiplier, and an operation with a failed pass also reports cause 8. No fault-free operation raises the cause. The check changes no latency, throughput, result, flag or port.

Each operation carries a predicted residue through its pipe, formed from the residues of its input coefficients and from the digits that the datapath drops into sticky, and the rounding unit compares it with the residue of the coefficient that it receives. A residue cannot see a wrong shift of one addend against the other, so the alignment amounts are computed a second time from the exponents and the two copies are compared.

.. list-table:: Coverage of the datapath check
   :header-rows: 1
   :widths: 75 25

   * - Part
     - Checked
   * - coefficient path of the add pipe: alignment, addition and subtraction, the subtraction of compare, minimum and maximum, and the operand path of copy, negate, abs, quantize, rescale and round to integral
     - yes
   * - coefficient path of the multiplier: operand registers, multiples, multiplier digits, carry-save tree and final adders
     - yes
   * - FMA addend and its alignment, both passes of a decimal128 multiply
     - yes
   * - every borrowed pass of the elementary functions and of the binary64 conversions
     - yes
   * - alignment amounts of the add pipe and of the FMA addend
     - yes, by a second computation
   * - holding line, and the record up to the residue compare in the rounding unit (vdf_round)
     - yes
   * - exponents other than the alignment amounts
     - no
   * - operations with a NaN or infinite operand, status reads and writes
     - no
   * - control logic of every unit
     - no
   * - unpack decoders
     - no
   * - divider (vdf_div), and the datapaths of the elementary unit (vdf_elem), the conversion unit (vdf_cvt) and the binary64 conversion unit (vdf_bin)
     - no
   * - rounding increment and encoders of vdf_round
     - no
   * - completion buffer and register file
     - no

An error that is a multiple of 9 leaves the residue unchanged and is not detected. An example is a wrong multiple selected by a fault in the selection logic when the operand's residue is 0.

The testbench can rely on the following:

* A run without injected faults never reports cause 8.
* A single bit flipped in a data register of the checked path, in a cycle in which an operation holds that register, is either masked, so that the right result commits, or reported as cause 8 at that operation's commit. The data registers are those that hold BCD or BCD-4221 digits, the multiples and multiplier digits included.

Flips of residue, alignment-amount, selection and control registers carry no such guarantee. The RTL has no port, parameter or macro for fault injection. A testbench flips bits by hierarchical reference, and every checked register is a named register (``*_r``) that holds its operation's data for at least one cycle, with a valid bit and a tag beside it.

Completion
----------

Every accepted operation reports exactly once on the operation completion lane unless it is flushed first, and every accepted load reports exactly once on the load completion lane, in the cycle after its data arrives, unless it is flushed first. Reports can come in any order. A store is complete when it is accepted and is not reported.

Commit
------

The core commits up to two tags per cycle in program order, lane 0 the older. Lane 1 is used only together with lane 0. Each committed tag must be the oldest uncommitted operation, load or store. An operation or load can be committed from the cycle after its report, and a store from the cycle after its dispatch. A trapping operation is committed with nothing younger in the same cycle.

* An operation commit writes its destination and ORs its flags into the status register. A compare, a conversion to an integer or to binary64 and a status read write no register, and a status write writes no register and replaces the status register.
* A load commit writes its data to its register.
* A store commit reads its register and queues the data for the load-store unit. Committed stores leave on ``o_st_*`` in commit order, at most one per cycle, under ``i_st_ready``. An offered store keeps its tag, width and data on the port until it is taken.

An operation reads each source register, and a store its register, with the value of the youngest older operation or load that writes it, committed or not. Any number of writers of one register can be in flight.

Flow control
------------

Operations wait for issue in an issue queue of 8 entries, and ``o_op_ready`` is high when it has a free entry and low when it is full. They issue one per cycle in program order, and each holds a completion-buffer entry from its issue to its commit. The completion buffer has ``CB_ENTRIES`` entries, a parameter of ``vdf_top`` that must be a power of two from 2 to 16. It is 16 by default, which the throughput below assumes. While the completion buffer is full, no operation issues and the issue queue fills behind it.

A load or store holds an entry of the 16-entry load-store queue from its dispatch, and ``o_mem_ready`` is high when an entry is free and low when all 16 are held. A load gives its entry back at its commit, and a store when the load-store unit takes its data. Entries are given back from the oldest, and a load committed behind a store that waits for ``i_st_ready`` holds its entry until that store has left.

Flush
-----

A flush removes every operation, load and store younger than the flush tag, wherever it is, and cancels its report. Committed stores are never removed. After the flush cycle the core sends no load data for a flushed load, because its tag can be given out again.

Ordering rules
--------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Both commit lanes write one register
     - lane 1 (the younger) wins
   * - A store in lane 1 and an operation or load in lane 0 that writes its register
     - the store takes lane 0's new value
   * - A store in lane 0 and an operation or load in lane 1 that writes its register
     - the store takes the value before the cycle
   * - A trapping operation in lane 0 and a commit in lane 1
     - not allowed, so the unit ignores lane 1 and a simulation assertion fails
   * - Both lanes dispatch in one cycle
     - both are accepted, in the order of their tags
   * - The younger lane offered while the older lane is not ready
     - not allowed, because the younger could then be accepted first. The core asserts the younger valid only in a cycle in which the older lane's ready is high.
   * - Dispatch in the flush cycle
     - the operation, load or store is accepted and then removed if its tag is younger than the flush tag
   * - Commit in the flush cycle
     - performed, and committed tags must not be younger than the flush tag
   * - Completion report in the flush cycle for a flushed tag
     - void, and the core ignores it
   * - Result written in the flush cycle into a removed entry
     - discarded
   * - Load data in the flush cycle for a load that the flush removes
     - dropped, and the load does not report
   * - Load data in the cycle in which its load is dispatched
     - dropped, because a load waits for its data only from the next cycle
   * - Load data for a tag with no waiting load
     - dropped
   * - Commit of a tag that is not the oldest uncommitted, or earlier than the cycle after its report or dispatch
     - not allowed, and the outcome is undefined
   * - A status read or write behind operations in flight
     - it issues only after every older operation has committed

Reset
-----

Reset clears the issue queue, the pipes, the completion buffer, the load and store queue, and the status register (roundTiesToEven, traps disabled, flags clear). The register file is not reset, and its contents after reset are undefined. While ``i_rst_n`` is low no port accepts a transfer and every ready and valid output is low. Commits, flushes and load data in a reset cycle are ignored. One reset cycle is enough, and an operation, load or store can be accepted in the first cycle after reset.

Latency
-------

Latencies count from the cycle in which the core transfers the operation to the cycle of its report, with empty queues. An operation can issue in the cycle after its dispatch.

.. list-table::
   :header-rows: 1

   * - Operation class
     - Cycles in the unit
     - Dispatch to report, decimal64
     - Dispatch to report, decimal128
   * - add pipe (add to abs, status, illegal)
     - vdf_add 4 / 5
     - 10
     - 12
   * - multiply and FMA
     - vdf_mul 8 / 10
     - 14
     - 17
   * - divide, square root, remainder
     - vdf_div at most 24 / 44
     - at most 30
     - at most 51
   * - exp, ln, log10, 10^x
     - vdf_elem at most 48 / 100
     - at most 54
     - at most 107
   * - conversions
     - vdf_cvt 3
     - 9
     - 10
   * - binary64 to decimal64
     - vdf_bin 15
     - 21
     - illegal
   * - decimal64 to binary64
     - vdf_bin 15
     - 23
     - illegal
   * - load
     - none
     - 1 after its data
     - 1 after its data

A remainder develops e_x - e_y + 1 quotient digits in vdf_div, where e_x and e_y are the exponents of the leading digits of x and y. This count is the number of digits of the integer part of the magnitude of x/y, or one more. When it is above 16 (decimal64) or 34 (decimal128), the remainder takes one more cycle in vdf_div for each further digit, up to 789 and 12,327 cycles at the largest exponent difference, so the divide figures hold for a remainder only up to that count. Conversions take the figure of their result format, conversions to packed decimal the figure of their source format, conversions to an integer the decimal128 figure whatever their format, and an illegal operation takes the decimal64 figure of the add pipe. A status read or write takes the figure of its format field. A decimal128 BID operation with two or three register sources adds one or two cycles and holds issue for those cycles too. An add can wait up to four cycles in the holding line for a round slot, and a divide result waits for a free one, at most 21 cycles in decimal64 and 20 in decimal128. The cycles in a pipe are measured from its ``i_valid`` to its ``o_valid``.

An elementary operation books the multiplier cycles of its borrowed passes when it issues, and the round slot of its result 20 cycles before it asks for it, so neither its passes nor its result wait. A special argument, and exp of a decimal128 argument below 10^-20 in magnitude, ask too early for this and wait for a free round slot like a divide result. Under any traffic an elementary operation takes at most these cycles in vdf_elem.

.. list-table::
   :header-rows: 1

   * - Function
     - Decimal64
     - Decimal128
   * - exp, 10^x
     - 39
     - 58
   * - ln, log10
     - 43
     - 61

A binary64 conversion books the multiplier array in the fifth, sixth and seventh cycle after its issue and its round slot when it issues, so it never waits once issued. A multiply takes the array in the third cycle after its issue, and a decimal128 multiply also in the fourth. A stream of independent binary64 conversions issues one every three cycles, and a multiply, elementary operation or conversion at the head of the issue queue waits while one of the array cycles that it needs is booked.

A multiply that reaches the head of the issue queue in the five cycles after an elementary operation issues can wait up to five cycles (a decimal64 multiply up to three) for the multiplier cycles booked for the passes, and a multiply or add can find the announced round slot taken and wait for another, as behind any other booking.

The wait at issue is bounded by a proof on vdf_issue alone (``make formal``). An operation that is not flushed waits at most 94 cycles at the head of the issue queue, and at most 759 cycles from the cycle after its dispatch to its issue. The proof assumes that the operation at the head has its sources, a completion-buffer entry and, for a status operation, an empty completion buffer within 2 cycles, that the divider and the elementary unit make their last request within 66 cycles of issue, and that an elementary operation borrows at most 3 passes and asks for a booked round slot 20 cycles after booking it. A remainder with a long quotient can exceed the 66 cycles.

Throughput
----------

The unit accepts one decimal64 add or FMA per cycle, sustained, together with one load per cycle, when the operations and loads are independent, the core commits each tag in the cycle after its report, and load data arrives within 13 cycles of its dispatch. The load report leaves one cycle after the data and the commit follows one cycle later, so a load then holds its LSQ entry for 16 cycles, which is the depth of the queue. Such a stream needs both commit lanes in every cycle.

Observation points
------------------

The testbench may observe these internal signals, whose names are kept stable.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``u_retire.u_regfile.i_wr_en[1:0]``, ``i_wr_addr``, ``i_wr_data``
     - register-file writes, port 1 the younger
   * - ``u_retire.status_r``
     - status register
   * - ``u_add.i_valid``, ``u_add.i_upk.ctl.tag``, ``u_add.o_valid``, ``u_add.o_rnd.tag``
     - entry to and exit from vdf_add
   * - ``u_mul``, ``u_div``, ``u_elem``, ``u_cvt``: ``i_valid``, ``i_upk.ctl.tag``, ``o_valid``, ``o_rnd.tag``
     - entry to and exit from the other pipes, the exit being the cycle the record enters vdf_round
   * - ``u_bin``: ``i_valid``, ``i_upk.ctl.tag``, ``o_valid``, ``o_rnd.tag``
     - entry to and exit from vdf_bin, the exit being the cycle the record enters vdf_round
   * - ``u_div.o_req``, ``u_elem.o_req``
     - a divide or elementary result is ready and waits for a round slot
