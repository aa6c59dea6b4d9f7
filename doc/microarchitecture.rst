Microarchitecture
=================

``vdf_top`` contains the issue queue, the decode lanes, the pipes, the round stage, the completion buffer and the load and store queue, which pass operations to each other as the records given below. The reservation table relies on the cycle-level contracts of each unit. The behaviour seen at the ports is specified in the interface manual, and where the two differ the interface manual decides.

Cycle numbering
---------------

An operation issues in cycle ``t``. Issue selects its operands in that cycle and registers them, so the first unpack stage works in ``t+1``. Each unit is a chain of registered stages, and a unit of latency ``L`` that receives a record in cycle ``c`` presents it on its output register in cycle ``c+L``.

.. list-table:: Cycle of each step for an operation issued in cycle t
   :header-rows: 1

   * - Step
     - Decimal64
     - Decimal128
   * - vdf_unpack output (pipe input)
     - t+3
     - t+3
   * - vdf_add output (holding-line arrival A)
     - t+7
     - t+8
   * - vdf_mul output
     - t+11
     - t+13
   * - vdf_cvt output
     - t+6
     - t+6
   * - vdf_bin output
     - t+18
     - none (illegal)
   * - vdf_round entry E
     - pipe output cycle plus the hold
     - pipe output cycle plus the hold
   * - vdf_round exit X (report, CB write, bypass)
     - E+2
     - E+3

The round exit cycle is the cycle in which the ``vdf_round`` output register holds the result. In that cycle the result drives the operation completion report, is bypassed to operand select, and is written into its completion buffer (CB) entry at the clock edge that ends the cycle. The decimal128 timing class covers every operation whose format field is decimal128, the conversions to decimal128 and the conversions to an integer. A binary64 result forms a third class, with exit E+4.

Records
-------

The records are defined in ``vdf_pkg``, which also holds the field positions of the DPD and BID encodings and the helpers that several units share, such as the flush test ``flushed``.

.. list-table::
   :header-rows: 1

   * - Record
     - From
     - To
     - Contents
   * - ``ctl_t``
     - vdf_issue
     - every pipe
     - tag, CB index, opcode, result format and encoding (which set the timing class), source format and encoding, resolved rounding direction, destination, 64-bit integer operand, holding-line delay, illegal
   * - ``dec_t``
     - vdf_unpack
     - pipes
     - sign, class, exponent of the least significant digit, 34-digit BCD coefficient (or NaN payload), non-canonical input
   * - ``upk_t``
     - vdf_unpack
     - pipes
     - ``ctl_t``, three ``dec_t`` operands and the raw images of sources a and b
   * - ``rnd_t``
     - pipes
     - vdf_round
     - the rounding record below
   * - ``res_t``
     - vdf_round
     - vdf_retire, vdf_issue, ports
     - tag, CB index, kind, destination, 128-bit result, flags, trap and cause
   * - ``sb_t``
     - vdf_retire, vdf_lsq
     - vdf_issue
     - youngest producer of one source: hit, done, tag, width, data
   * - ``lsq_head_t``
     - vdf_lsq
     - vdf_retire
     - one of the two oldest uncommitted LSQ entries

The rounding record
~~~~~~~~~~~~~~~~~~~

The value of a finite record is ``(-1)^sign * coef * 10^exp``, where ``coef`` holds up to 36 BCD digits and ``sticky`` stands for nonzero digits below the least significant one. A record whose ``sticky`` is set carries at least p+1 significant digits, so the rounding digit of a full-precision result is always inside ``coef``. vdf_round finds the leading digit itself, so a pipe can hand over a coefficient with leading zeros. A binary64 record carries N and a binary scale instead, described with vdf_round (*Binary64 results*).

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``kind``
     - decimal, integer, packed, status write, binary64, or none (illegal operation)
   * - ``d128``, ``bid``
     - destination format and encoding
   * - ``rmode``
     - resolved rounding direction
   * - ``sign``, ``cls``
     - sign and class, where for a NaN ``coef`` holds the payload and ``cls`` tells quiet from signaling
   * - ``coef``, ``sticky``, ``exp``
     - the value before rounding
   * - ``pref_exp``
     - preferred exponent of an exact result, or the target exponent when ``fixed_exp`` is set
   * - ``fixed_exp``
     - round to exactly ``pref_exp`` (quantize, rescale, round-to-integral, to-integer), where a result that then needs more than p digits is an invalid operation
   * - ``quiet_inexact``
     - raise no inexact flag (round-to-integral without the exact variant)
   * - ``pass_through``
     - the result is an operand returned unchanged (copy, negate, abs, and minimum and maximum returning a number), so a signaling NaN stays signaling, nothing is raised and the result is never tiny
   * - ``flags``
     - flags raised so far, such as invalid for a signaling NaN operand
   * - ``data_exc``, ``illegal``
     - data exception and illegal operation, which always trap
   * - ``int_val``
     - integer result of the integer and status kinds
   * - ``check``, ``residue``, ``check_error``
     - predicted coefficient residue and failure of the datapath check (see *Residue checking*)

vdf_round applies the direction, the preferred exponent, clamping, overflow, underflow and subnormal rules, quiets signaling NaNs unless ``pass_through`` is set, trims a payload to its low p-1 digits, and encodes canonically. It also checks the flags against the trap enables, so the trap and cause leave with the result. The underflow trap is taken on tininess alone, while the underflow flag needs tininess and inexactness.

vdf_issue
---------

The issue queue (IQ) holds 8 operations in program order. ``o_op_ready`` is registered and is high when the IQ can take an operation in the cycle. An operation dispatched in a flush cycle is dropped when its tag is younger than the flush tag, and a flush drops every younger IQ entry.

Each entry is an ``iq_entry_t`` of ``vdf_pkg``, decoded at dispatch. Besides the fields of the operation it holds the sources the operation reads, its result kind and pipe, for a decimal128 BID operation the index of the last source the shared converter takes (``bid_last``), and the set of LSQ loads older than the operation (``older_loads``, one bit per LSQ entry, see Operand select). An illegal operation is held with no sources, kind none and the add pipe.

The head issues when all of these hold:

* every source in ``op_sources`` is ready (see Operand select)
* the CB has room (``i_cb_room``)
* the target pipe can take it and every booking it needs is free
* no status write is in the CB (``i_cb_status_busy``), and for a status operation the CB is empty
* it is not younger than a flush in the same cycle.

Issue allocates the CB entry in the same cycle (``o_alloc_*``, with the index ``i_cb_tail`` recorded in ``ctl.cb_idx``) and registers the operation towards vdf_unpack.

An undefined opcode, format or rounding encoding, a binary64 conversion with a decimal128 format, and a status write whose new rounding-mode field is above 4, complete as an illegal operation. It reads no source, passes through vdf_add in the decimal64 timing class, and allocates a CB entry of kind none that writes nothing and always traps.

The dynamic rounding direction is replaced at issue by the status-register field. A status read carries the status register in ``ctl.imm``.

Operand select
~~~~~~~~~~~~~~

``o_src_reg`` and ``o_src_older`` come from registers that hold the head. vdf_retire answers with the youngest CB entry writing each register, and vdf_lsq with the youngest load in ``o_src_older`` that writes it and is still held. The producer is the younger of the two answers. With no producer the source comes from the register file. A producer that is done supplies its data. A CB producer whose tag is on the round output in this cycle is bypassed from it, and an LSQ producer whose tag is on the load-data port is bypassed from the port, with bits 127:64 cleared for a 64-bit load. Otherwise the head waits.

The LSQ answer takes no tag compare. Because the core dispatches in program order, every load that the LSQ holds when an operation is dispatched is older than the operation. The set is captured at dispatch from ``i_lsq_loads``, the LSQ entries that hold an uncommitted load, together with the entry ``i_lsq_tail`` when a load is dispatched on the memory lane in the same cycle with an older tag (``i_mem_valid`` and ``i_lsq_ready`` set, ``i_mem_store`` clear). A load dispatched later is younger and never enters the set. In every cycle each IQ entry and the head copy keep only the bits still set in ``i_lsq_loads``, and so does the head copy when it is loaded from the next entry. Only the bit of a load dispatched in the same cycle is added unmasked. That vector is registered in vdf_lsq, so a bit outlives its load by one cycle, and vdf_lsq masks the set with ``o_loads`` again at the lookup. A committed load is not in ``o_loads``, also while its entry waits behind a committed store. A load committed in an earlier cycle is therefore no longer a producer, and a load freed by commit or flush leaves every set no later than the cycle in which its entry is given to a new load, because an entry is only allocated when it was free at the start of the cycle.

vdf_lsq then picks for each source the youngest load in the set that writes its register. Age is counted forward from ``o_tail``, where the oldest entry of a full queue sits. A load in the set is visible when no younger load in the set writes the same register, so two visible loads never write the same register. Visibility depends on the entry registers, the tail register and the older-load set, which is held in the head copy of vdf_issue, but not on the source registers, so it is decoded off the lookup path. A source picks the visible load whose register it names. The path from ``i_src_reg`` to ``o_lsq_sb`` is therefore one 5-bit register compare, an AND with the visible bit and the data multiplexer. A flush needs no action on the sets, since a flushed operation leaves the IQ and a flushed load leaves ``i_lsq_loads``.

.. list-table:: Signals between vdf_issue and vdf_lsq
   :header-rows: 1

   * - Signal of vdf_issue
     - Signal of vdf_lsq
     - Meaning
   * - ``o_src_reg``
     - ``i_src_reg``
     - source registers of the head, from the head copy
   * - ``o_src_older``
     - ``i_src_older``
     - older-load set of the head, from the head copy
   * - ``i_lsq_sb``
     - ``o_lsq_sb``
     - youngest older load writing each source, combinational
   * - ``i_lsq_loads``
     - ``o_loads``
     - entries that hold an uncommitted load, one gate after the entry registers
   * - ``i_lsq_tail``
     - ``o_tail``
     - entry that a dispatch on the memory lane takes, registered
   * - ``i_lsq_ready``
     - ``o_mem_ready``
     - the LSQ takes a dispatch in this cycle, registered

vdf_issue also reads ``i_mem_valid``, ``i_mem_store`` and ``i_mem_tag`` from the memory lane, in parallel with vdf_lsq. A load that a flush drops in its dispatch cycle can be marked in an operation dispatched beside it only when that operation is younger, and the flush then drops the operation as well.

Decimal128 BID sources
~~~~~~~~~~~~~~~~~~~~~~

vdf_unpack has one 113-bit binary-to-BCD converter. A decimal128 BID operation with n used sources spends n cycles in the issue stage. In each cycle the issue register presents the operation with ``o_iss_bid_en`` set and ``o_iss_bid_sel`` naming the source the converter takes, and ``o_iss_valid`` is set only in the last one. A stall, such as the hold behind a status write, can separate these cycles, and vdf_unpack keeps the earlier conversions until the last one arrives. All latencies count from that last cycle. The integer-to-decimal conversions and the binary64-to-decimal64 conversion use the converter for the integer operand (``o_iss_bid_sel`` 0) in their one cycle.

Reservation table
~~~~~~~~~~~~~~~~~

The table books, for each future cycle up to ``RSV_HORIZON`` (25), the round entry, the round exit, the holding-line arrival of vdf_add, the multiplier array input and the multiplier exit. Two further rows hold the array input and multiplier exit cycles that the elementary operation in flight may use for its borrowed passes. The round latency ``RL`` is 2 or 3 cycles by timing class, and 4 for a binary64 result.

.. list-table::
   :header-rows: 1

   * - Class
     - Bookings for an operation issued in cycle t
   * - add pipe
     - arrival A (t+7 or t+8), entry E = A+d and exit E+RL, for the smallest hold d in 0 to 4 with both free
   * - multiply
     - array input t+3 (and t+4 for decimal128), multiplier exit and entry E (t+11 or t+13), exit E+RL
   * - conversion
     - entry E = t+6, exit E+RL
   * - binary64 conversion
     - array input t+5, t+6 and t+7, multiplier exit t+13, t+14 and t+15, entry t+18, exit t+20 (to decimal64) or t+22 (to binary64)
   * - divide
     - none at issue, with one operation in flight
   * - elementary
     - pass rows: array input t+6+i and multiplier exit t+14+i for each pass slot i of its function and format, with one operation in flight
   * - announced result (``o_announce`` in cycle a)
     - entry a+21 and exit a+21+RL
   * - late result (divide, or elementary without announcement)
     - entry c+1 and exit c+1+RL for a grant in cycle c
   * - borrowed pass
     - array input c+1 and multiplier exit c+9 for a grant in cycle c

.. list-table:: Pass slots booked at issue (slot i is a grant in cycle c+2+i, with c the ``i_valid`` cycle of vdf_elem)
   :header-rows: 1

   * - Function
     - Decimal64
     - Decimal128
   * - exp
     - 1
     - 1, 2
   * - 10^x, ln
     - 0, 1
     - 0, 1, 2
   * - log10
     - 0
     - 0

A multiply issues only when its array input and multiplier exit are free in both the multiplier rows and the pass rows. An elementary operation issues only when the multiplier rows are free in the cycles of its own pass slots, which a binary64 conversion issued in the cycle before it can hold, so it waits at most one cycle for them. A multiply that reaches the IQ head in the five cycles after an elementary operation issues in cycle t can wait until t+6 (a decimal64 multiply is held back only from t+3 to t+5). A multiply issued before the elementary operation holds the array at most until t+3 and the multiplier exit at most until t+12, and a binary64 conversion issued before it has been checked against its pass slots, so the pass rows are always free when they are booked, and every pass is granted in the cycle it is requested. The pass rows are replaced when the next elementary operation issues and cleared by a flush that covers the operation. Slots that the arguments do not use stay empty.

vdf_bin presents its three passes to vdf_mul in the second, third and fourth cycles after its ``i_valid`` and receives each product eight cycles later, with no request and no grant. A binary64 conversion therefore issues only when its three array inputs and three multiplier exits are free in the multiplier rows and in the pass rows, its entry and exit are free, and no borrow request is refused. A conversion that reaches the IQ head in the three cycles after an elementary operation issues in cycle t can wait until t+4. Binary64 conversions issue at most one every three cycles, and an independent stream of them issues exactly one every three, because the exits of two conversions three or more cycles apart never meet. A flush does not release the bookings of a conversion, and its cycles go unused.

An add waits at issue when its arrival cycle is taken, because vdf_add cannot deliver two results in one cycle. A borrow request wins over a multiply or a binary64 conversion at the IQ head, and a refused one stops both from issuing until it is granted. At the top level no borrow request is refused.

All bookings of an operation are made in its issue cycle, which for a decimal128 BID operation is the last of its issue cycles, so issue bookings reach at most entry 18 and exit 22 cycles ahead (``RSV_ISSUE_REACH``, set by the decimal64-to-binary64 conversion).

vdf_elem announces its result request 20 cycles ahead (``ELEM_LEAD``) on ``o_announce``, with the format on ``o_req_d128``, which holds the operation's format from ``i_valid`` on. vdf_issue books the pair in the announcement cycle, from the unregistered announcement. Its entry lies 21 cycles ahead and its exit at least 23, beyond every slot that issue books in that cycle or has booked before. A late booking of the divider made in the same cycle or earlier finds a free pair no further than entry 20 and exit 22, because only issue bookings lie beyond its own request, and the elementary unit has no second operation that could have booked further out. The announced pair is therefore always free, which an assertion checks, and the request finds its grant due in the cycle it rises. A covering flush from the announcement to the grant releases the pair, and the announcement and request registers of vdf_elem are cleared by the flush as well as gated by it.

A late result without an announcement whose pair is free is granted in the cycle it asks, and the divider is served first when both units ask in one cycle. A late result that finds no free pair has the first free pair booked for it, and issue stalls for that one cycle so that the two bookings cannot meet. Issue bookings then reach at most entry 17 and exit 21, and at most one other late or announced booking lies further out, so the wait is at most 21 cycles for a decimal64 result and 20 for a decimal128 one. The farthest such pair (entry 22 and exit 24 for decimal64) is the last that ``RSV_HORIZON`` holds. A flush that covers a divide or elementary result waiting for a booked pair, announced or not, releases the pair. The release only clears the pair of the flushed result, and a booking made in the same cycle never uses it, because it saw the pair taken.

vdf_unpack
----------

Three lanes decode sources a, b and c in two stages. DPD declets are decoded by the standard's table, including the 24 non-canonical declets. Decimal64 BID coefficients use a 54-bit converter in each lane, and decimal128 BID coefficients and the integer operand use one shared 113-bit converter, whose earlier results wait in a register for the last cycle of the operation. A BID coefficient above 10^p-1 reads as zero, which in decimal128 covers every coefficient of the form whose combination field starts with 11. A NaN payload above 10^(p-1)-1 reads as zero. For the integer-to-decimal conversions lane a carries the integer operand as a finite value with exponent 0.

The unit is built from sub-modules whose outputs come from registers, so that each can be laid out alone under the port budget of the shared SDC.

.. list-table:: vdf_unpack sub-modules
   :header-rows: 1

   * - Module
     - Instances
     - Contents
   * - vdf_unpack_lane
     - 3
     - stage-1 operand register, 54-bit converter, DPD and BID decode, and the output register of the decoded operand
   * - vdf_unpack_convert
     - 1
     - source select, 113-bit converter, held coefficients, and the output register of the coefficient of every lane that takes it from this converter
   * - vdf_unpack
     - 1
     - valid and control registers of both stages, the raw operands for vdf_cvt, and the merge of the coefficient registers

A lane that takes its coefficient from the shared converter reports it on ``o_wide`` and leaves its own coefficient at zero, and vdf_unpack_convert loads zero for every other lane. The output coefficient is the OR of the two registers, which an assertion checks never overlap.

Every converter (vdf_bid_to_bcd) takes two cycles. In the first, each set bit k adds the BCD digits of 2^k into a binary sum for every decimal position, with no carry between positions, and the sums are registered. In the second, each sum is split at bit 5, and both parts are read in BCD from 32-entry tables (32 times the high part, and the low part). The digits that fall on each position add up to at most 39, one fold by ten leaves each position at most 12, and a decimal carry chain across the full width gives the result.

The select of the shared converter and the operand it picks come from the input ports, with the last source in the same cycle as the operation, so they cannot be registered in front of the converter without a third cycle. The first cycle therefore holds only the select and the column sums, and every fold is in the second.

Binary64 sources
~~~~~~~~~~~~~~~~

The conversion from binary64 (opcode 2C) has no register source. Its binary64 image arrives in the immediate field of the control, and lane a delivers it as an operand whose value is exactly ``coef`` times 2 to the power ``exp``. The exponent of a finite value is split as e = 32c + f with f from 0 to 31, where e is the exponent of the last significand bit (the biased exponent less 1075, and -1074 for a subnormal). The 53-bit significand is shifted left by f, which leaves it below 2^84 (26 digits), and the exponent keeps the multiple of 32, from -1088 to 960, for vdf_bin to index its constant table.

.. list-table:: Lane a for a binary64 source
   :header-rows: 1

   * - Source
     - ``cls``
     - ``exp``
     - ``coef``
   * - finite nonzero, significand m and exponent 32c + f
     - finite
     - 32c
     - m * 2^f in BCD
   * - zero
     - zero
     - 0
     - 0
   * - infinity
     - infinity
     - 0
     - 0
   * - NaN, quiet bit set or clear
     - quiet or signaling NaN
     - 0
     - bits 50:0 as an integer in BCD

The sign is bit 63 in every case, and ``noncanon`` is 0. Lanes b and c decode their register images as for every other operation.

The shifted significand, or the NaN payload, goes through the shared 113-bit converter in the operation's one issue cycle, as the integer of a from-integer conversion does (``o_iss_bid_sel`` 0). The shift works on the immediate, which comes from the issue register, beside the source select of the converter, and its result enters the integer select, so the path into the column sums gains one 2:1 multiplexer. The shift amount is the low five bits of the biased exponent plus 13, taken modulo 32. The shifter applies the offset of 13 first and the five bits as five fixed stages, and a final select takes the result 32 bits lower when the sum wraps. A subnormal reads its biased exponent as 1. Its bit-0 stage therefore comes last and its hidden bit is cleared after the shift, where a subnormal always leaves it, so the zero-exponent detect stays beside the shift stages.

An assertion checks that the coefficient of a binary64 source has no digit above the 26th. The checks on the integer conversions (the converter is enabled with select 0, every digit is below ten) cover the binary64 source as well.

.. list-table:: vdf_unpack sub-modules, binary64 additions
   :header-rows: 1

   * - Module
     - Addition
   * - vdf_unpack_lane
     - class, sign and coarse exponent of a binary64 image (lane a only)
   * - vdf_unpack_convert
     - fine shift of the binary64 significand and payload select ahead of the 113-bit converter

vdf_add and the holding line
----------------------------

vdf_add takes one operation per cycle and presents it on its output register 4 cycles later for decimal64 and 5 for decimal128, with the hold chosen at issue on ``o_hold``. Illegal operations take the decimal64 latency. A decimal128 record spends its extra cycle in a register after the last working stage, so both classes share one output register.

Every operation goes through one datapath. Add and subtract use it directly. Compare, minimum and maximum use it as a magnitude subtraction. The one-operand operations, and the NaN and infinity results, pass their operand through it as an addition of zero.

Two combinational sub-modules hold part of this logic, while every stage register stays in vdf_add. vdf_add_special decodes the opcode in stage 1 and decides from the operand classes which NaN, infinity or invalid result an operation takes, together with the preferred exponent and the controls of the compare, minimum, maximum, quantize, rescale, round-to-integral and sign operations. vdf_add_compare forms the compare result and the minimum and maximum choice in stage 3 from the carry and all-nines outputs of the adder.

.. list-table:: vdf_add stages
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - opcode decode, NaN and infinity rules, exponent difference (saturated at 72), leading zeros of both coefficients, swap so that the larger exponent is on the high side
   * - 2
     - shift amounts, high operand shifted up, low operand shifted down with sticky, nine's complement of the low operand for an effective subtraction
   * - 3
     - 36-digit BCD addition on a Kogge-Stone carry tree, compare result, minimum and maximum selection
   * - 4
     - ten's complement of a negative difference, zero detection and the sign of an exact zero, record assembly
   * - 5
     - decimal128 only, no logic

The high operand moves up until its leading digit is at the top of a window of p+2 digits, one digit lower for an effective addition so that the carry fits. The low operand moves down by the remaining distance. The record coefficient therefore never has more than p+2 digits, and a record with sticky set has at least p+1. An effective subtraction with sticky set subtracts one more unit in the last place, which keeps the truncated coefficient exact.

.. list-table:: Rounding record from vdf_add
   :header-rows: 1

   * - Operation
     - Value
     - ``pref_exp``
     - Controls
   * - add, subtract
     - exact sum, or its leading digits with sticky
     - min(ea, eb)
     -
   * - minimum, maximum
     - the chosen operand
     - its exponent
     -
   * - quantize
     - a
     - exponent of b
     - ``fixed_exp``
   * - rescale
     - a
     - ``ctl.imm``
     - ``fixed_exp``
   * - round to integral
     - a
     - max(ea, 0)
     - ``fixed_exp``, and ``quiet_inexact`` without the exact variant
   * - copy, negate, abs
     - a with its new sign
     - exponent of a
     - ``pass_through``
   * - compare
     - integer, one-hot ``CMP_*`` bit
     -
     -
   * - status read, status write
     - integer ``ctl.imm``
     -
     -

The holding line ``vdf_hold`` has ``HOLD_MAX`` slots. A record with hold d of 1 or more enters slot d-1 and moves down one slot per cycle, leaving from slot 0 exactly d cycles after it arrived. A hold of zero is a combinational path from the vdf_add output register into the first stage of vdf_round. Issue books distinct exit cycles, so an arrival never meets a waiting record, and assertions check it. The record that leaves vdf_hold is all zeros while its valid is low, so the round merge in vdf_top ORs it in without a select, and the late bypass condition drives the record bits only once. A flush removes younger records as they are loaded into any stage of vdf_add or any slot. A record on the output of either unit in the flush cycle is removed by the next stage.

vdf_mul
-------

vdf_mul takes one multiply or FMA per cycle and presents its rounding record 8 cycles later for decimal64 and 10 for decimal128. Its array multiplies the 34-digit coefficient of a by 17 digits of b in one pass. A decimal64 operation needs one pass. A decimal128 operation takes the array in two consecutive cycles, the high half of b first and the low half second, and the reservation table keeps the second cycle free. Borrowed passes of vdf_elem use the same array.

Array
~~~~~

The multiples 2a, 4a and 5a are formed digit by digit, each digit from its own digit of a and at most the two digits below it, so no carry propagates. Each multiplier digit selects two partial products, one of 0, a, 4a and 5a and one of 0, 2a and 4a, which covers the digits 0 to 9 without recoding. A pass therefore has 34 partial products of 35 digits.

The partial products are kept in BCD-4221, where every 4-bit pattern is a digit from 0 to 9. A 3:2 decimal carry-save adder applies binary full adders bit by bit, giving a sum digit and a carry digit of twice the weight. The carry digit is recoded to 5211 and shifted one bit left, which doubles it back into 4221 and moves the weight-5 bit into the digit above.

The tree is split into three sub-trees (``vdf_mul_subtree``) of six multiplier digits each, the last with a zero sixth digit. A sub-tree registers the multiples and its multiplier digits at its inputs, and in stage 2 it selects its 12 partial products and reduces them to two 40-digit vectors in 5 levels. The array registers the six vectors, and in stage 3 the last 4 levels reduce them, with two merge inputs, to the two vectors of the product. In the low pass of a decimal128 operation the merge inputs are the two vectors of the high pass, which the merge registers took one cycle earlier, shifted up by 17 digits, so the second pass ends with the full 68-digit product. The two vectors are converted to BCD and added in two 34-digit halves in consecutive stages.

Every vector in the tree is non-negative and the vectors sum to the product, so each one stays below 10^68 and the carry out of the top digit can be dropped. The vectors of a sub-tree sum to a times at most six digits of b, below 10^40, and those of a high pass to a product below 10^51, so the merge registers keep 51 digits.

The split keeps the multiply latency and makes every sub-tree a layout partition under 40,000 cells (18,613 cells in ``make synth-vdf_mul_subtree``, against 94,728 for the whole array before the split). The shared constraints give a path from a register to an output port, or from an input port to a register, 70% of the period, and a path from an input port to an output port 40%. A sub-tree therefore starts from registers of its own and ends at the registers of the array. The multiples registers are moved into the sub-trees, each of which keeps a copy, and the last 4 levels are moved into stage 3, in front of the low half of the add, which had about 1,700 ps of slack before the split. A carry-save level takes about 205 ps at the slow corner.

.. list-table:: Stage slack of the split array at the slow corner, alone under the shared constraints and in the synthesis of the whole unit
   :header-rows: 1

   * - Path
     - Partition
     - Alone (ps)
     - In vdf_mul (ps)
   * - stage 1, unit inputs through the array input select and the multiples to the sub-tree inputs
     - vdf_mul_glue
     - +522
     - +1,243
   * - stage 2, sub-tree registers through the partial product selection and 5 levels to the array registers
     - vdf_mul_subtree
     - +490
     - +1,237
   * - stage 3, array registers through 4 levels, the BCD conversion and the low 34-digit add
     - vdf_mul_glue
     - +884
     - +911

Addition
~~~~~~~~

Behind the array the product is added to the addend. A multiply adds zero at the product exponent. The term with the larger exponent moves up until its leading digit reaches the top of a window of 35 digits for decimal64 or 70 for decimal128, one digit lower for an effective addition so that the carry fits. The leading digit of the product is placed from the sum of the operand digit counts, which can be one too high, and the window leaves room for that. The other term moves down by the remaining distance, and the digits it loses set sticky. An effective subtraction with sticky set leaves out the +1 of the ten's complement, which subtracts one more unit in the last place and keeps the truncated difference exact.

The adder is a compound adder that gives the sum and the sum plus one. A negative difference is the nine's complement of the plain sum, so no second carry chain is needed. Decimal64 uses the low 35 digits in one stage, and decimal128 adds the high 35 digits in a stage of its own. The last stage keeps the leading 36 digits of the result and folds the rest into sticky. A record with sticky set therefore has at least p+1 significant digits, and a record without it is exact. When the addend lies far below the product it contributes only sticky and possibly the extra unit of a subtraction, and when it lies far above, the product does the same to the addend.

.. list-table:: vdf_mul stages for an operation entering in cycle c
   :header-rows: 1

   * - Stage
     - Decimal64
     - Decimal128
     - Work
   * - 1
     - c
     - c, c+1
     - NaN, infinity and invalid rules, exponent sum and shift amounts, multiples of a
   * - 2
     - c+1
     - c+1, c+2
     - partial product selection and 5 carry-save levels in each sub-tree
   * - 3
     - c+2
     - c+3
     - last 4 carry-save levels with the merge of the high pass, conversion to BCD, low 34 digits of the product
   * - 4
     - c+3
     - c+4
     - high 34 digits of the product
   * - 5
     - c+4
     - c+5
     - alignment of product and addend, sticky, nine's complement
   * - 6
     - c+5
     - c+6
     - low 35 digits of the sum
   * - 7
     -
     - c+7
     - high 35 digits of the sum
   * - 8
     - c+6
     - c+8
     - sign and magnitude, leading digit count
   * - 9
     - c+7
     - c+9
     - leading 36 digits, sticky, record assembly

Stage 2 holds the partial product selection and 5 carry-save levels, and stage 3 holds the last 4 levels in front of a carry chain of 34 digits. No other stage holds more than one carry chain of up to 35 digits. The record is on the output register in c+8 or c+10. The two formats share stages 5, 6, 8 and 9. A decimal64 operation that would meet a decimal128 operation in stage 8 would also leave in the same cycle, which the reservation table does not allow, and an assertion checks it.

.. list-table:: Rounding record from vdf_mul
   :header-rows: 1

   * - Operation
     - Value
     - ``pref_exp``
   * - multiply
     - exact product, or its leading 36 digits with sticky
     - ea + eb
   * - FMA
     - exact a * b + c, or its leading digits with sticky
     - min(ea + eb, ec)

Special results
~~~~~~~~~~~~~~~

A NaN source gives the first signaling NaN in the order a, b, c, quieted, or else the first quiet NaN, with its sign and payload. A signaling NaN raises invalid. When no source is a NaN, 0 x infinity and an FMA that adds infinities of opposite sign give the default quiet NaN and raise invalid, so fma(0, infinity, qNaN) returns the quiet NaN without invalid. An exact zero result of an FMA whose product and addend have opposite signs is +0, or -0 under roundTowardNegative. Otherwise a zero takes the sign of the product. Overflow and underflow are left to vdf_round. The record exponent lies between -12421 and 12256, well inside its 16 bits.

Borrowed passes
~~~~~~~~~~~~~~~

vdf_mul takes borrowed passes from vdf_elem and from vdf_bin. One multiplexer picks the pass in front of the array, and the pass runs through the array like a decimal64 multiply. Its owner travels with it in the ``owner`` field of the record beside the array (``OWNER_BIN`` for vdf_bin). Behind the array the product waits in four registers, with one valid bit per owner, so the exact 51-digit product is on ``o_pass_prod`` in s+8 for a pass that enters in cycle s. A pass takes no rounding and no CB entry.

.. list-table:: Borrowed-pass ports of vdf_mul
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``i_pass_valid``, ``i_pass``
     - in
     - pass of vdf_elem
   * - ``i_bin_pass_valid``, ``i_bin_pass``
     - in
     - pass of vdf_bin
   * - ``o_pass_valid``
     - out
     - product of a vdf_elem pass, registered
   * - ``o_bin_pass_valid``
     - out
     - product of a vdf_bin pass, registered
   * - ``o_pass_prod``
     - out
     - product of either owner, registered
   * - ``o_pass_error``
     - out
     - the product failed its check, with ``o_pass_valid`` or ``o_bin_pass_valid`` (see *Residue checking*)

The reservation table keeps the two owners apart and away from multiplies. Assertions check that the two pass inputs are never valid together, that neither meets a multiply in its array input cycle or the second array cycle of a decimal128 operation, and that no product meets a rounding record at the output. A flush removes a pass of either owner on every stage, as for a multiply.

Flush
~~~~~

A flush removes every operation and pass younger than the flush tag, on the input in the arrival cycle and on every stage register, including the register that holds a decimal128 operation for its second pass. The output register in the flush cycle may still be valid, and vdf_round removes it.

vdf_div
-------

vdf_div computes divide, square root and remainder in both formats with a radix-10 digit recurrence that retires one quotient digit per cycle. It holds one operation at a time, because vdf_issue sends no second divide until the first is granted or flushed. The result leaves as a late result. The unit raises ``o_req`` from a register when the record is ready. In the cycle after ``i_grant`` it raises ``o_valid`` from a register and drives ``o_rnd`` from the result registers, which are not written again before the end of that cycle.

Recurrence
~~~~~~~~~~

Both coefficients are first shifted so that their leading digit is nonzero, which makes the divisor d a value in [1, 10) and keeps subnormal and unnormalized operands on the same path as normal ones. The partial remainder w starts at x/10 and each cycle computes

``w[j] = 10 * w[j-1] - q[j] * d``

with the quotient digit q[j] in -9 to 9. The quotient is built on the fly in two registers, Q and QM = Q - 1 ulp, each of which takes the new digit at a position named by a one-hot pointer. A negative digit loads Q from QM, so no iteration propagates a borrow.

The residual is kept as signed decimal digits in -7 to 7, four bits each, in a frame of 36 digits whose top digit has weight 10. Each digit is split as ``|q| = 5h + l`` with h in 0 to 2 and l in -2 to 2, and the sign of q is applied to both parts.

.. list-table:: Digit split
   :header-rows: 1

   * - ``|q|``
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
   * - h
     - 0
     - 0
     - 1
     - 1
     - 1
     - 1
     - 1
     - 2
     - 2
   * - l
     - 1
     - 2
     - -2
     - -1
     - 0
     - 1
     - 2
     - -2
     - -1

A step therefore subtracts or adds one of 5d and 10d and one of d and 2d. None of these multiples needs an adder. 10d is a shift by one digit, and every column of 2d and 5d is a BCD digit made from two digits of d. A column of 2d is twice its digit, less 10 when that reaches 10, plus one when the digit below is 5 or more. A column of 5d is 5 for an odd digit plus half the digit below, rounded down. The multiples are formed from the registered base in parallel with the digit selection, which only steers them. Each column adds the shifted residual digit and the two signed multiple digits, so its sum lies in -25 to 25. The sum is split into a transfer in -2 to 2 and a digit in -5 to 5, and the digit plus the transfer from the column below is the new residual digit, again in -7 to 7. Every residual digit therefore depends only on its own column and the one below, and no iteration contains a carry chain.

Digit set and selection
~~~~~~~~~~~~~~~~~~~~~~~

The digit set -9 to 9 is maximally redundant (redundancy factor 1), so the residual stays bounded by ``|w| < d`` and the selection intervals of neighbouring digits overlap by a whole divisor. The digit is chosen from an estimate E of 10w made from the five leading residual digits, in units of 0.01, and from the divisor truncated to two fractional digits (dt, an integer of 100 to 999). The digit magnitude is the largest k with 2E >= (2k-1)*dt, and the digit is negative when 2E <= -dt. The nine constants (2k-1)*dt are computed once per divide and registered, so an iteration only converts five signed digits to an 18-bit value and compares it with nine registers on each side. The step controls for h and l are ORs of the one-hot digit.

The selection error is bounded as follows. The dropped residual digits are worth less than 0.0078 and the truncation of d costs less than 0.09 at digit 9, so the chosen digit satisfies ``|10w - q*d| < d/2 + 0.1``, which is below d for every d of at least 1. At digit 9 the bound ``|10w - 9d| < d`` follows from ``|w| < d``. The residual bound is therefore kept strictly, so the final residual is never equal to plus or minus d and Q and QM are the only candidates for the truncated quotient.

A digit set of -5 to 5 would need fewer multiples, but its overlap is d/9, which would require an estimate and a divisor truncation of about three more digits and selection constants that depend on more divisor digits. The split digit keeps the full digit set and its short selection, and costs one more operand in each column.

Square root
~~~~~~~~~~~

The square root uses the same residual datapath with the partial root S in place of the divisor. The radicand is placed so that its value X lies in [1, 100), with one more digit shift when the exponent of its leading digit is odd. The first two root digits are the integer square root k of the four leading digits of X (an integer below 10^4), computed by a bank of 89 constant compares, and the residual starts at 10 * (X - (k/10)^2). Each further cycle subtracts s * (2S + s * u), where u is the weight of the new digit. The part s * 2S is formed from the split multiples of the base 2S exactly as the divide forms s * d, and s^2 * u is always subtracted, as a constant in the two columns at the pointer. Doubling a BCD number carries at most one into each column, so 2S needs no adder and is registered with the new Q at the end of each cycle. The base digits at the pointer column and below are zero, so only the column above it carries both multiples and the tens of s^2, and their sum there is at most 17 in magnitude, which keeps every column sum within -25 to 25. The selection uses dt = 2S truncated to two fractional digits, recomputed from the new Q at the end of each cycle and registered with its nine multiples.

Using 2S in place of S plus the true root inflates the digit estimate by at most 5 * e^2 * u/S for a root error of e units of the last digit, with e below 1. Starting after two exact digits (u = 0.1, S of at least 1) keeps this below half a digit, and where it reaches that size the digit is already 9.

Remainder
~~~~~~~~~

The remainder runs the divide recurrence for exactly the digits of the integer quotient, n = Ex - Ey + 1, where Ex and Ey are the exponents of the leading digits. The final residual w is then the remainder modulo d in the frame, so the quotient digits themselves are not kept. Only the parity of the last digit is kept, because Q ends in that digit and QM in the one below it. The truncated remainder r is w, or w + d when w is negative.

The final cycle runs the step once more with the digit 5, or -5 when w is negative. This gives 10w - 5d or 10w + 5d, which is five times 2r - d in both cases, and QM holds it for the next cycle. In the rounding cycle its sign and zero decide the result. The quotient rounds up when 2r is larger than d, or equal with an odd quotient, and the result is then d - r with the sign of x inverted. Both r and d - r are w or -w with d added or not, so one carry-free column sum forms the result in signed digits and a single BCD adder converts it. When Ex - Ey is below -1, x is less than a tenth of y and the result is x itself.

A remainder whose integer quotient has more than p digits takes one more cycle per digit. The largest exponent difference, 12287 in decimal128, takes 12327 cycles. A flush stops it in any cycle.

Stages and cycles
~~~~~~~~~~~~~~~~~

Cycle c is the cycle of ``i_valid``.

.. list-table:: vdf_div states
   :header-rows: 1

   * - State
     - Cycles
     - Work
   * - idle
     - c
     - operand capture, class rules and special results, leading-zero counts, divisor shift
   * - normalize
     - c+1
     - dividend or radicand shift, leading-digit exponents, result exponent, iteration count
   * - setup
     - c+2
     - residual recoded to signed digits, selection constants, root start value k
   * - root
     - c+3, square root only
     - residual 10 * (X - (k/10)^2), Q and QM from k, base 2S and its selection constants
   * - iterate
     - one per digit
     - digit selection, residual step, Q and QM update
   * - final
     - 1
     - residual sign and zero, truncated quotient and sticky bit, 10w -+ 5d for a remainder
   * - remainder round
     - 1, remainder only
     - round to nearest with ties to even, result in BCD
   * - request
     - until the grant
     - ``o_req`` asserted, record held

The divisor and the dividend share one shifter, the divisor in the idle cycle and the dividend in the normalize cycle. The setup and root states share the recoding to signed digits and the computation of the selection constants.

.. list-table:: Cycles from i_valid to o_valid with an immediate grant
   :header-rows: 1

   * - Operation
     - Digits
     - Decimal64
     - Decimal128
   * - divide
     - p+2
     - 23
     - 41
   * - square root
     - p+1
     - 21
     - 39
   * - remainder, n integer-quotient digits
     - n
     - n+6
     - n+6
   * - special results (NaN, infinity, zero operands, invalid)
     - none
     - 2
     - 2

A remainder whose integer quotient has at most p digits runs at most p+1 iterations and meets the same limits as divide, 24 cycles for decimal64 and 44 for decimal128. A remainder with x less than a tenth of y takes 3 cycles.

The state that carries an operation through these steps is listed below.

.. list-table:: vdf_div registers
   :header-rows: 1

   * - Register
     - Contents
   * - ``state_r``, ``req_r``, ``out_valid_r``
     - control state, the request and ``o_valid``, all reset
   * - ``residual_r``
     - the dividend or radicand coefficient until the setup or root state, then 36 signed digits in -7 to 7
   * - ``base_r``
     - the normalized divisor, or 2S for a square root
   * - ``res_coef_r``, ``quotient_minus_r``, ``pointer_r``
     - Q, QM and the one-hot position of the next digit (Q is held in the coefficient register of the record until the final state, and QM holds 10w -+ 5d for the rounding cycle of a remainder)
   * - ``thresholds_r``
     - the nine selection constants
   * - ``count_r``
     - iterations left, 14 bits for the longest remainder
   * - ``last_odd_r``, ``rem_odd_r``, ``rem_negative_r``, ``twice_top_r``
     - parity of the last quotient digit, parity of the truncated quotient, sign of w, and the digit and transfer of 10w -+ 5d above the frame
   * - ``res_*_r``
     - the fields of the rounding record, which drive ``o_rnd``

Timing
~~~~~~

The iteration path runs from the residual and threshold registers through the digit-term sum, the 18 threshold compares, the one-hot digit and its h and l controls, the steering of two multiples and the signed-digit adder, and back into the residual register. The iteration result enters that register through the last mux level, after the loads of the earlier states. The multiples start from the registered base in parallel with the selection. In ``make synth-vdf_div`` (slow RVT libraries of ASAP7, before placement, ideal clock) this path is the slowest of the unit and of the whole block. The next is the update of the square-root selection constants from the new Q, whose result also enters its register through the last mux level. The rounding cycle of a remainder starts from registers and runs through a sign tree, one column sum and the BCD adder into ``res_coef_r``, with several hundred picoseconds of slack. The final cycle registers the step result in QM, so no path runs from the selection through the step into that adder.

The unit stays below the 40,000 cells of one layout partition in ``make synth-vdf_div`` and is laid out whole.

Rounding record
~~~~~~~~~~~~~~~

.. list-table:: Rounding record from vdf_div
   :header-rows: 1

   * - Operation
     - Value
     - ``pref_exp``
   * - divide
     - p+2 quotient digits, with sticky set for a nonzero remainder
     - ea - eb
   * - square root
     - p+1 root digits, with sticky set for a nonzero remainder
     - floor(ea/2)
   * - remainder
     - the exact remainder
     - min(ea, eb)

An exact quotient or root is delivered whole with sticky clear, and vdf_round removes its trailing zeros and picks the exponent nearest the preferred one. The quotient of two normalized coefficients is above 0.1, so of its p+2 digits at least p+1 are significant, and the root of a value in [1, 100) has a nonzero first digit.

.. list-table:: Special results
   :header-rows: 1

   * - Case
     - Result
   * - a NaN operand
     - the first signaling NaN in the order a, b, else the first quiet NaN, with invalid for a signaling NaN (vdf_round quiets it)
   * - 0/0, infinity/infinity, square root of a negative nonzero, remainder(infinity, y), remainder(x, 0)
     - invalid
   * - finite nonzero / 0
     - infinity with the exclusive-or of the signs, division by zero
   * - infinity / finite or zero, square root of +infinity
     - infinity
   * - finite / infinity
     - zero with the exclusive-or of the signs and the smallest exponent of the format
   * - 0 / finite nonzero, square root of a zero, remainder(0, y)
     - zero with the sign rule of the operation and the preferred exponent
   * - remainder(x, infinity)
     - x with its exponent

Request and flush
~~~~~~~~~~~~~~~~~

``o_req`` comes from a register set on entry to the request state and is held until ``i_grant``. ``o_req_d128`` is the format of the held operation. A flush that covers the operation returns the unit to idle in the same cycle and masks ``o_req`` in that cycle, so the operation cannot be granted after it is flushed. ``o_valid`` may still be set in the flush cycle, and vdf_round removes that record.

Unit testbench
~~~~~~~~~~~~~~

``dv/unit/div`` drives vdf_div alone. The expected values come from Python integers. A record with sticky clear must equal the exact value, and a record with sticky set must carry at least p+1 digits with the exact value strictly between ``coef * 10^exp`` and ``(coef+1) * 10^exp``. The vectors cover all nines, quotients with long runs of 9 and 0, exact quotients with trailing zeros, subnormal and unnormalized operands, perfect squares, remainder ties, remainders around p integer-quotient digits and at the largest exponent difference, every special case, flushes in every cycle of an operation and grants delayed by up to 13 cycles.

vdf_elem
--------

vdf_elem computes exp, ln, log10 and 10^x for one operation at a time. It works on a digit recurrence that retires one decimal digit per cycle, with the selection by rounding of A New Decimal Antilogarithmic Converter, section III. The range reduction and the first factor of the logarithm need products wider than the unit holds, and these are computed on borrowed passes of the vdf_mul array. The result is held until vdf_issue grants a round entry slot, as for the divider.

The unit is split into seven modules. vdf_elem holds the operation, the sequencer, the pass list, the request and the result register. vdf_elem_reduce holds the exponent estimate of exp and selects the operands of each borrowed pass. vdf_elem_arg classifies the argument and builds the special records. vdf_elem_iter places the argument and the borrowed products into the remainder W, and holds W, the digit selection and the row selection of the antilogarithm. vdf_elem_prod, beside it, holds the product E, the resolved remainder and the correction, and registers the digit for its own step. vdf_elem_log places the products for the accumulator B, and holds the logarithm digit selection and B. vdf_elem_final applies the final step and builds the computed record. Each constant table is a module of its own, so that it can be synthesized and measured alone.

.. list-table:: Constant tables
   :header-rows: 1

   * - Module
     - Instantiated in
     - Contents
   * - vdf_elem_first_rom
     - vdf_elem_iter
     - first factor of the antilogarithm and 100 times its logarithm, 35 entries
   * - vdf_elem_row_rom
     - vdf_elem_iter
     - row fractions c of the antilogarithm for j = 1 to 39, ten digits at a time
   * - vdf_elem_log_rom
     - vdf_elem_log
     - logarithm terms for j = 2 to 14, both functions
   * - vdf_elem_series_rom
     - vdf_elem_log
     - linear, quadratic and cubic series terms, both functions
   * - vdf_elem_log_first_rom
     - vdf_elem_log
     - logarithm of the first factor c1, 19 factors for each function
   * - vdf_elem_c1_rom
     - vdf_elem_arg
     - first factor c1 as a pass operand, by the two leading digits of m
   * - vdf_elem_k_rom
     - vdf_elem_reduce, six instances
     - multiples of 0.434294 for the exponent estimate

The widths, iteration counts and pass constants are in ``vdf_elem_pkg``, with the types of the step index, the signed digit and the table ports. The types of the unit, the carry-save step, the operand placement shared by W and B, the sum of the leading digits of W that both digit selections read, and the digits of k are in ``vdf_elem_types_pkg``. Both packages are written by hand. Only the table modules are generated, by ``rtl/gen_vdf_elem_pkg.py``, which reads the widths and counts from the two packages and stops when the ln 10 constants or the j = 2 log thresholds of ``vdf_elem_pkg`` differ from the values it computes. vdf_elem_log_first_rom and vdf_elem_c1_rom each contain the table of the shared first factor number by the leading digits of m.

.. list-table:: Datapath registers
   :header-rows: 1

   * - Register
     - Digits
     - Form
     - Contents
   * - W
     - 2 integer (modulo 100), 44 fraction
     - BCD sum digits and one carry bit per digit
     - scaled remainder of both directions
   * - E
     - 1 integer, 44 fraction
     - fraction as BCD sum digits and one carry bit per digit, integer digit exact in two's complement (-1 to 2)
     - product of the antilogarithm factors, plain BCD after the correction cycle
   * - B
     - 5 integer, 47 fraction
     - BCD sum digits and one carry bit per digit
     - logarithm result, k ln10 - A or k - A
   * - B product
     - 5 integer, 47 fraction, and a sign
     - plain BCD
     - k ln10 product placed for B, added in the cycle after it is taken
   * - digit
     - one signed digit, -9 to 9
     - two's complement
     - e_j of the logarithm look-ahead

Antilogarithm
~~~~~~~~~~~~~

Exp and 10^x both compute e^m with m in (-ln10, 1). The argument is first brought to m and a power of ten k.

* exp with ``|x| < 1`` takes k = 0 and m = x.
* exp with ``|x| >= 1`` takes k = floor(\|x\|/ln10), plus one when x is positive, from an estimate inside the unit. The decode cycle multiplies the six leading digits of x by 0.434294 as column sums of the partial products, folded into sum digits and carry bits, and the next cycle resolves them and takes the integer digits. The products k ln10 (one pass, two in decimal128) are then subtracted from 10x in W.
* 10^x takes k = ceil(x) and m = (x - k) ln10, from two passes of the fraction digits against ln10 (three in decimal128). A positive argument adds -10 ln10 to W as a constant.

W starts as W[1] = 10m. The integer part i of W[1], read from its four leading positions, selects the first factor E[2] = f from a table of 35 entries (i from -25 to 9), with W[2] = 10 W[1] - 100 ln f and \|W[2]\| < 5.5. Step 1 repeats j = 2 without scaling W, so it takes a digit from -5 to 5 and leaves W below 0.65, and the steps from j = 2 on then see the same range as with a finer first table. For j = 1 to J the digit e_j is the integer part of the three leading positions of W (tens, units and tenths), rounded on the tenths. Each position counts its sum digit plus its carry bit, without the carry from below, and the three positions are combined in parallel. The hundredths are not read, because the round-up on them lay on the longest path of the step. The step is

    W[j+1] = 10 W[j] - 10 e_j + c_j(e_j), with c_j(e) = 10 e - 10^(j+1) ln(1 + e 10^-j)

The digit term enters the tens digit as -e_j modulo 10, and c_j, a fraction below 0.13, comes from the row table, which gives ten rows at once, one for each digit from -5 to 5 except 0. The table is addressed by the index register alone, so its rows settle while the digit is chosen, and the digit only selects one of them. Rows up to j = 14 hold c_j, row 14 holds the series term e^2 10^-13 / 2, and every later row is that term shifted right by one digit per step, a pattern of at most three digits whose place the table decodes. The step is one carry-save addition, so W needs no carry chain.

The repeated step at index 1 computes W' = W[2] - e + c_2(e)/10, which is the step of j = 2 divided by ten. It leaves W unshifted, places -e at the units digit with the tens digit as its sign, and takes row 1 of the table, which holds c_2(e)/10 for the digits -5 to 5. c_2(e) itself reaches 1.29 at e = -5 and would not fit the row fraction. E takes the factor (1 + e 10^-2) as in any step of j = 2. Every load of W (argument, products, the first factor and the digit steps) shares one carry-save step, whose operand is selected by the step.

E follows one cycle behind with E[j+1] = E[j] + e_j E[j] 10^-j. E is held in carry-save form, because a 45-digit carry chain after the shift by j and the multiples did not fit the cycle (-285 ps in ``make synth``), although the adder was already a prefix network. The 44 fraction digits hold a sum digit and a carry bit each. The integer digit T is held as an exact signed number, because it reads -1 while a carry is still pending in the fraction, and a digit kept modulo 10 would then read 9 and spoil the multiple. The step adds to the sum digits and carry bits four vectors shifted right by j: 0 or 5 times the sum digits, a multiple in {-2 to 2} of them, e_j times the carry bits, and the two digits of e_j T placed at 10^(44-j). The multiples of the sum digits keep one digit below the cut, so each is the exact multiple truncated. A negated vector is added as its nine's complement with a unit at the last digit and lowers T by one. The six vectors are summed digit by digit (at most 50), and the tens of each column are added to the units of the next. That position sum (at most 14) is split once more into a sum digit and a carry bit into the position above, so the stored form holds. The digit is decoded into these selections as it is chosen, so the E step starts from registers.

After the last digit W is resolved. The correction cycle adds W[J+1] 10^-(J+1), the sum digits and the carry bits of E in one 3:2 step and one carry chain, which leaves E in plain BCD and removes the residual for results near one. W and E take the same 46-digit carry chain in these two cycles. The result is E 10^k.

J is 21 in decimal64 and 39 in decimal128. The sequencer counts the index from 1, the repeated step, to J.

Exp of an argument of decimal128 with ``|x|`` below 10^-20 is taken as the sum 1 + x, formed in B without iterating, which gives ``o_valid`` in c+6. The neglected x^2/2 stays below a hundredth of the bias of the final step.

Logarithm
~~~~~~~~~

The coefficient is normalized to m in [0.5, 5) with x = m 10^k. The two leading digits select a first factor c1 with at most three significant digits, and one pass forms M[2] = m c1, so that W[2] = 100 (M[2] - 1) lies in (-5.2, 10.0]. The 84 intervals of m share 18 factors besides 1, so the table of their logarithms has 19 entries for each function. When c1 is one the pass is skipped. B starts at -ln c1 (or -log10 c1), and the products k ln10 (one pass, two in decimal128) or k itself are added to it. The decode cycle only registers k and loads the pass list. B takes -ln c1 and k in the next cycle, which is the first cycle of the wait for the first-factor product, and when c1 is one m - 1 is placed into W in the same cycle.

Each digit updates W[j+1] = 10 (W[j] + e_j) + e_j W[j] 10^(1-j) in three carry-save steps. W is shifted right by j-1 digits straight from its register, so the shift does not wait for the digit. Each shifted sum digit plus its carry bit (0 to 10) and e_j index a product table, which gives the units and the tens digit of the multiple, already as nine's complements for a negative digit. The first step adds the correction -e_j 10^(3-j) when the sum of W has wrapped past 50, which is read from the tens position of W alone, the second adds the units vector with 10 e_j in its top digit, and the third adds the tens vector. B takes 10^j ln(1 + e_j 10^-j), shifted right by j - sigma, from a table up to j = 14 (j = 8 in decimal64), and from the three series terms e, -e^2 10^-j / 2 and e^3 10^-2j / 3 (divided by ln10 for log10) beyond. B adds at most four terms in a cycle, each in one carry-save step: a product, the table or linear term, the quadratic term and the cubic term.

The digit is chosen in one of two ways.

* A select cycle rounds the five-digit estimate of W[j] itself. It is used for j = 2, 3 and 4, where j = 2 uses the thresholds of -round(W / (1 + W/100)), and for the first digit of a run. The estimate is compared against 18 constant thresholds as an unsigned BCD number with 5 added to its top digit, which keeps the order of the ten's complement values.
* From j = 5 on, the cycle that applies e_j also chooses e_(j+1) = -round(10 (West[j] + e_j)), which leaves out e_j W[j] 10^(1-j) (below 0.086). The rounded value lies in -9 to 9, so it is formed from the units digit of West plus e_j (mod 10), the tenths digit and a round-up when the hundredths digit is 5 or more, without a comparison.

The run has 24 digits in decimal64 and 42 in decimal128. B is resolved, its sign taken, and its magnitude is the result. The sign is known from the argument (k < 0, or k = 0 and m < 1), and a negative result adds one unit of 10^-47 less to B in its first cycle, so that the magnitude is the nine's complement of the resolved B and needs no second carry chain.

When k = 0 and c1 = 1 the argument is near one. Let s be the number of zero fraction digits of m - 1. With sigma = s - 2 (at least 0) the run starts at j0 = sigma + 2 with W[j0] = 10^j0 (m - 1), and B holds the result scaled by 10^sigma, so the relative precision does not depend on the distance from one.

Borrowed passes
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Use
     - a (34 digits)
     - b (17 digits)
     - Passes
   * - exp, k ln10
     - ln10, digits 1 to 34 and 35 to 68
     - ``|k|``
     - 1 (decimal128 2)
   * - 10^x, f ln10
     - ln10, digits 1 to 34 and 35 to 68
     - fraction digits 1 to 17 and 18 to 34
     - 2 (decimal128 3)
   * - ln and log10, first factor
     - normalized coefficient
     - c1
     - 1, none when c1 = 1
   * - ln, k ln10
     - ln10, digits 1 to 34 and 35 to 68
     - ``|k|``
     - 1 (decimal128 2), none when k = 0

The pass list holds up to three passes. ``o_borrow_req`` is raised from a register while a pass waits, a refused request stays up, and a grant in cycle s sends the pass on ``o_pass`` in s+1. A nine-bit line shifts a marker from each grant, and a product on ``i_pass_valid`` is taken only when the marker of a pass of the current operation reaches its end. The list holds only the number of passes and the issue and return pointers, because the operands of each pass follow from the function, its place in the list and registers that hold for the whole operation. Products return in issue order. The shift and sign that place the next product into W or B are registered a cycle ahead, when the list is loaded and when the product before it is taken, so the placement starts from registers and from the product input of the unit. The argument of exp and of exp near one is placed the same way, with the shift set in the arrival cycle. A grant in a cycle whose flush covers the operation is not taken, so no pass leaves, and the array slot that vdf_issue booked for it stays unused.

The first pass is requested in c+2 (exp in c+3, after the exponent estimate), and each further pass in the cycle after the grant of the one before. vdf_issue books all of these cycles for the function and format when the operation issues (see Reservation table), so at the top level every request is granted in the cycle it rises. A simulation assertion checks that a pass requested while every earlier one was granted at once falls on a booked slot, and vdf_top asserts that no borrow request is refused.

A logarithm adds the k ln10 products to B while it iterates. A product is placed and registered in vdf_elem_log in the cycle it is taken, and B adds it in the next cycle. The register is loaded without the flush condition, so neither the flush tag nor the product input reaches the accumulator in the same cycle. A flushed product does no harm, because B is cleared at the next accept. When a product is taken in or after the last digit step, or is still in flight then, the sequencer waits in the drain state (ST_LDRAIN) until it has been added, and then resolves B. At the top level this state is not reached, because every pass is granted as requested. The last product then returns by c+13 and reaches B in c+14, while the last digit step of a logarithm with c1 = 1 comes in c+29 (c+47), and later still after a first-factor pass. The unit testbench reaches the state by withholding grants.

Final step
~~~~~~~~~~

The value (E, or the magnitude of B) is cut after its leading digit. Under roundTowardPositive, roundTowardNegative and roundTowardZero the unit adds 5 at significant digit p+5 and tests digits p+1 to p+4. When they are all zero, the record carries the p leading digits with sticky clear, raises inexact in ``flags`` (and underflow below 10^emin) and sets ``pref_exp`` to ``exp``. Otherwise, and always under the two rounding-to-nearest directions, the record carries p+2 digits with sticky set. The record is faithful when the datapath error stays below half a unit of digit p+4, and the iteration counts keep it below a tenth of that.

The snap cycle registers the value from digit p+5 up, with a zero digit above its leading digit, and the request cycle applies the 5 as a carry into digit p+4 when digit p+5 is 5 or more. A carry that reaches the zero digit moves the window of p+4 digits up by one. The record then leaves vdf_elem_final, and vdf_elem selects it or the special record of the argument and adds the fields of the operation.

.. list-table:: Rounding record from vdf_elem
   :header-rows: 1

   * - Result
     - Value
     - ``pref_exp``
     - ``flags``
   * - computed
     - p+2 digits with sticky, or p digits after the final step
     - equal to ``exp``
     - inexact and underflow after the final step only
   * - exact (exp and 10^x of zero, 10^n, ln 1, log10 10^n)
     - the exact value
     - 0
     - none
   * - overflow, underflow
     - 10^(p+1) with sticky at exponent 20000 - p - 1 or -20000 - p - 1
     - equal to ``exp``
     - none
   * - exp and 10^x of a tiny argument
     - 10^(p+1) with sticky at exponent -(p+1), or p+2 nines with sticky at exponent -(p+2)
     - equal to ``exp``
     - none
   * - NaN argument
     - quiet NaN with the payload and sign of the argument
     -
     - invalid for a signaling NaN

Special arguments
~~~~~~~~~~~~~~~~~

The decode cycle sends these to the request without iterating.

* Exp and 10^x treat an argument with ``|x| >= 20000`` as certain overflow or underflow, and one whose adjusted exponent is at most -(p+3) (exp) or -(p+4) (10^x) as tiny, which gives 1 plus or minus a sticky.
* 10^x of an integer returns 1 at exponent n. A value outside the format overflows or underflows in vdf_round.
* Ln and log10 of a zero give -infinity with division by zero, of a negative number invalid, of one +0, and log10 of 10^n the integer n.
* Infinities and NaNs follow the special-argument table of the interface manual.

Sequencing
~~~~~~~~~~

The operation arrives in cycle c, where the leading zeros are counted and the coefficient is normalized. Cycle c+1 decodes the argument, loads the pass list and the first W or B terms.

.. list-table:: Cycle of each step with immediate grants (i_valid in cycle c)
   :header-rows: 1

   * - Step
     - exp, ``|x| >= 1``
     - 10^x
     - ln, log10
   * - exponent estimate
     - c+1, c+2
     -
     -
   * - first pass granted
     - c+3
     - c+2
     - c+2
   * - last product taken
     - c+12 (c+13)
     - c+12 (c+13)
     - c+12 (c+13), the first factor in c+11
   * - first digit (repeated step)
     - c+13 (c+14)
     - c+13 (c+14)
     - c+12 to c+17 (j = 2 to 4, two cycles each)
   * - last digit
     - c+34 (c+53)
     - c+34 (c+53)
     - c+38 (c+56)
   * - E update, correction
     - c+35, c+36 (c+54, c+55)
     - c+35, c+36 (c+54, c+55)
     -
   * - B resolved, magnitude
     -
     -
     - c+39, c+40 (c+57, c+58)
   * - final step
     - c+37 (c+56)
     - c+37 (c+56)
     - c+41 (c+59)
   * - ``o_req``
     - c+38 (c+57)
     - c+38 (c+57)
     - c+42 (c+60)
   * - ``o_valid``
     - c+39 (c+58)
     - c+39 (c+58)
     - c+43 (c+61)

Figures in parentheses are for decimal128. Exp with ``|x| < 1`` needs no pass and gives ``o_valid`` in c+28 (c+46). A logarithm with c1 = 1 places m - 1 in c+2, starts its digits in c+3 and gives ``o_valid`` in c+34 (c+52), or in c+32 (c+50) near one when its run starts at j0 >= 5. A special argument gives ``o_valid`` in c+3.

Every refused borrow request and every cycle without a grant adds one cycle. At the top level no borrow request is refused, so the passes keep the cycles above under any traffic.

The result request is announced on ``o_announce`` ``ELEM_LEAD`` (20) cycles before ``o_req`` rises. The announcement leaves its register in the cycle after the digit step that lies 17 steps before the last one. A logarithm whose products are still due in that step is not announced, because it may drain, but at the top level its products have returned long before. vdf_issue books the round pair for the announced request at once, and the request is granted in the cycle it rises. Special arguments, and exp of a decimal128 argument below 10^-20 in magnitude (adjusted exponent -21 or less), request too early to be announced and take the late path, which waits at most 21 cycles in decimal64 and 20 in decimal128.

.. list-table:: Worst cycles in vdf_elem under any traffic (schedule with immediate grants, plus the wait for a round pair on the late path)
   :header-rows: 1

   * - Function
     - Decimal64
     - Decimal128
   * - exp with ``|x| >= 1``, 10^x
     - 39
     - 58
   * - exp with ``|x| < 1``
     - 28
     - 46
   * - ln, log10
     - 43
     - 61
   * - exp with ``|x|`` below 10^-20
     -
     - 6 + 20 = 26
   * - special arguments
     - 3 + 21 = 24
     - 3 + 20 = 23

Flush and request
~~~~~~~~~~~~~~~~~

A flush that covers the operation's tag, in any cycle including the arrival cycle, returns the sequencer to idle, empties the pass list and clears the marker line, so products of its passes still in flight are ignored. ``o_req`` comes from a register and is gated by the same flush condition, so it drops in the flush cycle itself, and a grant in that cycle does not raise ``o_valid``. A grant loads ``o_rnd`` from the record in the same cycle, so ``o_valid`` follows one cycle after the grant. ``o_announce`` is gated by the flush condition in the same way, and vdf_issue releases a pair that it has booked for a request that a flush removes.

.. list-table:: Request signals between vdf_elem and vdf_issue
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``o_borrow_req``
     - to vdf_issue
     - a pass waits, held until granted
   * - ``i_borrow_grant``
     - from vdf_issue
     - the pass leaves on ``o_pass`` in the next cycle
   * - ``o_announce``
     - to vdf_issue
     - one cycle, exactly ``ELEM_LEAD`` cycles before ``o_req`` rises
   * - ``o_req``, ``o_req_d128``
     - to vdf_issue
     - the result waits for a round slot, with its format, held until granted
   * - ``i_grant``
     - from vdf_issue
     - the result enters vdf_round in the next cycle

Cells and area
~~~~~~~~~~~~~~

The figures come from the flow's synthesis with the project's config, ``make synth-vdf_elem``, whose report keeps every sub-module as its own hierarchy. Each row counts the module with its carry chains and tables. The control is vdf_elem less its sub-modules, with the carry chain of the exponent estimate, which lay in vdf_elem on both commits and is now in vdf_elem_reduce with the pass operands. "Before" is commit 6460022, ahead of the placement, carry-chain and final-step cuts listed below, and "after" is commit eb29ae7. The flow merges vdf_elem_first_rom and vdf_elem_k_rom into their parents, so their own figures come from ``make synth-<table>`` on commit 6460022, and no table changed between the two commits.

.. list-table:: Cells and area of vdf_elem by sub-module and table
   :header-rows: 1

   * - Part
     - Cells before
     - Area before (um^2)
     - Cells after
     - Area after (um^2)
     - Measured with
   * - vdf_elem
     - 119,221
     - 13,185
     - 102,622
     - 11,238
     - ``make synth-vdf_elem``
   * - control (vdf_elem less its sub-modules)
     - 18,967
     - 2,354
     - 9,185
     - 1,171
     - ``make synth-vdf_elem``
   * - vdf_elem_iter (W, digit selection, rows, placement)
     - 28,319
     - 2,977
     - 31,350
     - 3,295
     - ``make synth-vdf_elem``
   * - vdf_elem_prod (E and the correction)
     - 23,834
     - 2,657
     - 20,573
     - 2,301
     - ``make synth-vdf_elem``
   * - vdf_elem_log
     - 35,051
     - 3,838
     - 33,255
     - 3,625
     - ``make synth-vdf_elem``
   * - vdf_elem_final
     - 9,836
     - 1,040
     - 5,142
     - 538
     - ``make synth-vdf_elem``
   * - vdf_elem_arg
     - 3,214
     - 319
     - 3,117
     - 308
     - ``make synth-vdf_elem``
   * - vdf_elem_first_rom (first digit, first factor)
     - 1,150
     - 113
     - 1,150
     - 113
     - ``make synth-vdf_elem_first_rom``
   * - vdf_elem_row_rom (antilogarithm rows)
     - 3,313
     - 295
     - 3,313
     - 295
     - ``make synth-vdf_elem``
   * - vdf_elem_log_rom (logarithm table)
     - 4,802
     - 459
     - 4,802
     - 459
     - ``make synth-vdf_elem``
   * - vdf_elem_series_rom (series terms)
     - 1,016
     - 89
     - 1,016
     - 89
     - ``make synth-vdf_elem``
   * - vdf_elem_log_first_rom (logarithm of the first factor)
     - 1,319
     - 128
     - 1,295
     - 125
     - ``make synth-vdf_elem``
   * - vdf_elem_c1_rom (first factor of the logarithm)
     - 195
     - 17
     - 191
     - 18
     - ``make synth-vdf_elem``
   * - vdf_elem_k_rom (exponent-estimate multiples, each of six)
     - 70
     - 7
     - 70
     - 7
     - ``make synth-vdf_elem_k_rom``

vdf_mul has 111,173 cells and 14,473 um^2 in the same flow (commit baeb9f7). On commit eb29ae7 the worst setup slack of vdf_elem at WC was +424 ps after the cuts, at its exponent scale register, and +270 ps before, and the worst hold slack at BC was +47 ps. The cuts:

* The control placed the products and the argument with four general shifters into W and two into B. vdf_elem_iter now has one shifter for W, whose largest steps come first so that each level is only as wide as the steps after it reach, and vdf_elem_log places the two k ln10 passes at their fixed shifts and x near one with a short shift.
* The carry chains that resolve B, and W and E, ripple through the digits in one gate per digit instead of a prefix adder. A resolve step has the whole cycle.
* The final step registers the value from its bias digit up and applies the bias as a carry into the window, which removes a 52-digit adder and shortens the register.
* The pass list keeps only its count and pointers, and the special record and the raw coefficient are no longer registered, because their sources hold for the whole operation.

log10 keeps its own tables. Forming it from ln with one borrowed pass by 1/ln10 would remove the log10 half of the logarithm, first-factor and series tables (about 3,600 cells), but the pass and the add of k after it take about ten cycles after B is resolved, which would put log10 at about 53 cycles in decimal64, above the specification's 48. The error bound would also gain the rounding of 1/ln10 and of the product.

Layout partitions
~~~~~~~~~~~~~~~~~

vdf_elem is over the 40,000 cells of a layout partition, so it is laid out as four of its sub-modules and ``vdf_elem_glue``, the rest of the unit, which holds the control, vdf_elem_arg and vdf_elem_reduce with the exponent-estimate tables. Every port of a partition is registered on one side, and each partition meets the shared constraints of the layout alone (see Array under vdf_mul). The figures come from ``make synth-<partition>`` on commit eb29ae7.

.. list-table:: Layout partitions of vdf_elem
   :header-rows: 1

   * - Partition
     - Cells
     - Setup WC alone (ps)
     - Hold BC alone (ps)
     - Ports
   * - vdf_elem_iter
     - 31,794
     - +476
     - +59
     - The borrowed product comes from the input port of vdf_elem, which vdf_mul drives from a register. The argument, the placement shift and sign, the step index and the step controls come from registers of vdf_elem, and the logarithm digit from the digit register of vdf_elem_log. W leaves from its registers, and the antilogarithm digit and the first factor go into registers of vdf_elem_prod.
   * - vdf_elem_prod
     - 21,797
     - +493
     - +49
     - The W inputs come from registers of vdf_elem_iter, and the digit, the first factor and the step controls go straight into its own registers. E leaves from its register.
   * - vdf_elem_log
     - 34,199
     - +253
     - +50
     - The products come from the input port of vdf_elem and are registered here, and x near one is placed from registers of vdf_elem. The leading digits of W come from registers of vdf_elem_iter. The function, the format, the step index and the term shift are copied into registers of its own in the decode cycle, so that the table paths start from them. The digit and the magnitude leave from registers.
   * - vdf_elem_final
     - 5,009
     - +144
     - +53
     - Every input comes from a register. The computed record goes through the selection of the special record into the result register of vdf_elem.
   * - vdf_elem_glue
     - 9,715
     - +530
     - +47
     - The borrowed products pass through as wires. The other outputs come from registers through the sequencer decode, except the clear of W and B and the product loads, which come from the valid, flush and product inputs of vdf_elem through a few gates and end at registers of the receiving partition. The inputs from the other partitions end in registers.

Elementary function numerics
----------------------------

vdf_elem computes exp and 10^x with the decimal antilogarithm recurrence of A New Decimal Antilogarithmic Converter, section III, and ln and log10 with the matching multiplicative normalization. One datapath of decimal128 width serves both formats. A decimal64 operation runs fewer digit steps on the same registers and so carries more guard digits than it needs. The tables are generated by ``rtl/gen_vdf_elem_pkg.py`` from values computed at 160 digits, and the constants of ``vdf_elem_pkg`` are checked against the same values.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Integer digits
     - Fraction digits
     - Form
   * - W, scaled remainder
     - 2, ten's complement modulo 100
     - 44
     - carry-save, one BCD sum digit and one carry bit per position
   * - E, antilogarithm product
     - 1, exact, -1 to 2
     - 44
     - carry-save, one BCD sum digit and one carry bit per position, resolved once after the last step
   * - B, logarithm accumulator
     - 5, ten's complement
     - 47
     - carry-save
   * - logarithm table terms
     - 2, ten's complement
     - 44
     - constant, rounded to nearest

W is the only register in the digit-selection loop of the antilogarithm, and the rows come from the table by the index register. E follows W one digit step behind and has no carry chain in its step. E keeps 44 fraction digits for a result of at most 34, and B keeps 47.

Antilogarithm
~~~~~~~~~~~~~

The argument is reduced to m in the natural-log domain. The recurrence drives W[j] = 10^j (m - sum of ln(1 + e_i 10^-i)) towards zero while E collects the product of the factors (1 + e_i 10^-i), and the result is E 10^k.

For exp, an argument with \|x\| >= 1 takes k = floor(\|x\| / ln 10), plus one when x > 0, from the six leading digits of x times 0.434294 inside the unit. One round of passes forms m = x - k ln 10. An argument with \|x\| < 1 keeps k = 0 and m = x. For 10^x, x = n + f with an integral n, m = f ln 10 comes from one round of passes, and a positive fraction is moved to (-ln 10, 0] by raising n by one.

.. list-table:: Borrowed passes of the antilogarithm
   :header-rows: 1

   * - Function
     - Decimal64
     - Decimal128
   * - exp, \|x\| >= 1
     - ln 10 (34 digits) times k
     - ln 10 as two 34-digit parts times k (two passes)
   * - exp, \|x\| < 1
     - none
     - none
   * - 10^x, non-integral x
     - ln 10 (34 digits) times the high and the low 17 digits of f (two passes)
     - the same, and the low part of ln 10 times the high digits of f (three passes)

The error budget needs ln 10 to about 23 digits in decimal64 and 43 in decimal128, because k reaches 400 and 6200 in range. It is carried to 34 and 68 digits, since a pass takes a 34-digit operand anyway.

The estimate q of \|x\| / ln 10 truncates x after its sixth digit (at most 0.1 below x, since \|x\| < 2 10^4) and 1/ln 10 after 0.434294 (4.9 10^-7 below), so it lies less than 0.053 below the exact quotient. For x > 0, k = floor(q) + 1 is then either exact or one too small, and m lies in (-ln 10, 0] or in [0, 0.123). For x < 0 the estimate is raised by 0.06 before k = -floor(q), so k is either exact or one too large in magnitude, and m lies in (-ln 10, 0] or in (0, 0.139). m never falls below -ln 10, so E stays above 0.1 in both formats, and E ends below 1.15 when k is off by one. The first-factor table covers m from -2.5 to 1.0.

The first digit generalizes the single e_1 of the reference, which takes its factor from a short list of half- and quarter-step values because its index is coarse. Here the first factor is chosen by the integer part i of W[1] = 10 m, and one more digit step at the scale of j = 2 absorbs the coarse index. W[1] is read from the four leading positions of the redundant sum with the carries among them, so the estimate lies less than 0.0112 below W[1], and m lies in [i/10, (i + 1.0112)/10). The entry holds f = exp(i/10 + 0.05), rounded to four fraction digits (a change of ln f by at most 5 10^-4), and 100 ln f in W format, rounded to nearest even at 44 fraction digits. W[2] = 100 (m - ln f) then lies in [-5.04, 5.14), inside the range [-5.388, 5.5) from which the rounded estimate gives a digit of -5 to 5. The generator checks this bound for every entry.

The repeated step takes e = round(West) with West - e in [-0.5, 0.5), so W[2] - e lies in [-0.5, 0.512), and W' = W[2] - e + c_2(e)/10 lies in [-0.5, 0.641) because c_2(e) is at most 1.29. The step at j = 2 then takes a digit of -1 to 1 and gives W[3] = 10 (W' - e_2) + c_2(e_2) in [-5, 5.17), since c_2(+-1) is below 0.051.

From the repeated step on, the digit is chosen by rounding an estimate of W[j]. The estimate adds the three leading sum digits (tens, units and tenths) and the carry bits at those positions without the carry from below, so it lies between W - 0.112 and W. The digit is the integer part of the estimate plus one when its tenths position is 5 or more. A tenths position of at most 4 leaves W[j] - e_j below 0.4 + 0.112, and one of at least 5 leaves it at -0.5 or above, so W[j] - e_j stays in [-0.5, 0.512). Reading the hundredths as well would narrow this only to [-0.5, 0.502), which the bounds below do not need. The step is

    W[j+1] = 10 W[j] - 10^(j+1) ln(1 + e_j 10^-j) = 10 W[j] - 10 e_j + c_j(e_j)

The fraction c_j(e) = 10^(j+1) (u - ln(1 + u)) with u = e 10^-j is positive and below 0.13 from j = 3, so \|W[j]\| <= 5.3 and \|e_j\| <= 5 from j = 3 on, while \|e_2\| <= 1. The rows therefore cover the digits -5 to 5, only -1 to 1 at j = 2, and -5 to 5 in row 1 of the repeated step.

The series of c_j(e) is e^2 10^(1-j) / 2 - e^3 10^(1-2j) / 3 + ..., and a term of W[j+1] weighs 10^-(j+1) in the result. Replacing c_j by its first series term from step j_s on leaves a relative error below the sum of e^3 10^-3j / 3 over j >= j_s, which is at most 41.7 10^-3j_s. With the budget of 10^-4 of a unit of digit p+2 (relative weight 10^-(p+2)), j_s must be at least 8 in decimal64 and 14 in decimal128. Replacing ln(1 + u) by u alone would leave e^2 10^-2j / 2 and need j_s of 12 and 21. The shared table holds c_2(e)/10 in row 1 and c_j for j = 2 to 13, rounded to nearest even at 44 fraction digits, and row 14 holds the series term 12.5 10^-13 at most, which is exact at 44 digits up to j = 40 and is shifted down one digit per step. The table has 132 rows of 44 digits (ten in row 1, two at j = 2 and ten from j = 3 to 14), against 741 rows of 46 digits for a table of the whole term.

E starts at E[2] and takes E[j+1] = E[j] + e_j E[j] 10^-j, with e_j split into 0 or 5 and a digit from -2 to 2. The multiples are formed from the sum digits, the carry bits and the integer digit separately, each shifted right by j digits and truncated before its ten's complement is taken, so a step loses less than 3 units of 10^-44. After the last digit J, the remainder L = W[J+1] 10^-(J+1) is added to E directly, which stands for E (1 + L) with E taken as 1 and leaves an error of (1 - E) L.

.. list-table:: Digit steps of the antilogarithm
   :header-rows: 1

   * - Format
     - Last digit index J
     - Steps
   * - decimal64
     - 21
     - j = 1 (repeated step at the scale of j = 2) to 21
   * - decimal128
     - 39
     - j = 1 (repeated step at the scale of j = 2) to 39

Logarithm
~~~~~~~~~

The normalized coefficient gives x = m 10^k with m in [0.5, 5), so that ln m and k ln 10 never cancel for k != 0. A first factor c1 close to 1/m, indexed by the two leading coefficient digits, is applied by one borrowed pass of m times c1, and W[2] = 100 (m c1 - 1) lies in (-5.2, 10.0]. c1 is 1 for m in [0.95, 1.1), where the pass is skipped. Going up in m, the generator takes for the lowest interval not yet served the smallest three-digit c1 with W[2] above -5.2 at its bottom, and keeps it for every following interval whose top still gives W[2] <= 10. This gives 18 factors from 0.198 to 1.90 besides 1, and the generator checks the bound for every interval. The accumulator starts at B = k ln 10 - ln c1 for ln, with k ln 10 from one pass in decimal64 and two in decimal128, and at B = k - log10 c1 for log10, which needs no pass.

Each step multiplies M = 1 + W 10^-j by (1 + e_j 10^-j) and subtracts the logarithm of that factor from B.

    W[j+1] = 10 (W[j] + e_j) + e_j W[j] 10^(1-j)

The multiple of W is formed from the sum digits and carry bits as unsigned numbers and corrected when the redundant sum has wrapped modulo 100. The wrap is taken as a tens position (sum digit plus carry bit) of 5 or more. The positions below it add less than 11.2 to the unsigned sum, and \|W\| <= 10.5 keeps that sum at 10.5 or below when it has not wrapped and at 89.5 or above when it has. The tens position is then at most 1 or at least 8, so the test cannot be mistaken.

.. list-table:: Digit selection of the logarithm
   :header-rows: 1

   * - Step
     - Rule
   * - j = 2
     - e = -round(W / (1 + W/100)) by 18 thresholds, which covers the whole W[2] range
   * - j = 3 and 4, and the first step near 1
     - e = -round(West + 0.0005) from the five-digit estimate, whose error is below 0.00112
   * - later steps
     - e_(j+1) = -round(10 (West[j] + e_j) + 0.0056), chosen during step j

The last rule ignores e_j W[j] 10^(1-j), which is at most 0.09 from j = 4, and \|W\| stays below 5.3.

.. list-table:: Digit steps of the logarithm
   :header-rows: 1

   * - Format
     - Steps
   * - decimal64
     - j = j0 to j0 + 23
   * - decimal128
     - j = j0 to j0 + 41

Near 1
~~~~~~

An argument with k = 0 and c1 = 1 has m = 1 + u with \|u\| < 0.1, and its logarithm is close to u. An accumulator of fixed scale would lose the leading zeros of u, so the normalization starts later with a scaled accumulator. Let s be the number of zero digits after the leading 1 of m, or for m < 1 the number of leading nines of m less one (all 34 when every digit is a nine). With sigma = max(0, s - 2), the first step is j0 = sigma + 2 with W[j0] = 10^j0 u, every logarithm term is placed sigma digits higher in B, and the result is B 10^-(47 + sigma). The scaled result is then at least 0.95 10^-4, so the relative precision does not depend on u. Other arguments start at j0 = 2.

Logarithm table
~~~~~~~~~~~~~~~

The logarithm terms 10^j ln(1 + e 10^-j) and 10^j log10(1 + e 10^-j) come from a table for small j. Beyond it three series terms are used, e, -e^2 10^-j / 2 and e^3 10^-2j / 3, each divided by ln 10 for log10. The extent of the table follows from the precision of the result.

The final step needs the datapath value with an error below 0.005 of a unit of digit p+2, that is p+4 digits and a margin. The scaled result is at least 0.95 10^-4, so digit p+2 lies at 10^-(p+6) in B or above, and the error budget is set in that unit.

The first neglected term of the series is e^4 10^-3j / 4, and B takes the term at 10^(sigma-j), so it stands for e^4 10^(sigma-4j) / 4 in B. In the first step of a run \|W\| < 1 and \|e\| <= 1, and after it \|W\| <= 5.3 gives \|e\| <= 5. With the table up to row J, the largest neglected term comes from the second step of a run that starts at sigma = J - 2, and amounts to 156 10^(p-3J) units of digit p+2. It must stay below 10^-5 of a unit, a five-hundredth of the budget, which needs J >= (p + 7.2) / 3.

.. list-table::
   :header-rows: 1

   * - Format
     - Precision of the result
     - Table rows
     - Series terms from
     - Largest neglected term
   * - decimal64
     - 16 + 4 digits, error below 0.005 of digit 18
     - j = 2 to 8
     - j = 9
     - 1.6e-6
   * - decimal128
     - 34 + 4 digits, error below 0.005 of digit 36
     - j = 2 to 14
     - j = 15
     - 1.6e-6

The cubic term is left out of a step once its shift in B, 3j - sigma, reaches 49 (the 47 fraction digits of B and the 2 integer digits of the entry), because it then lies wholly below the last digit of B. Its floor would add one unit of B at every step with a negative digit and, for results next to a rounding midpoint, push them over it. Leaving it out loses less than one unit of 10^-47 in B per step. The cubic entries have two integer digits and overflow from \|e\| = 6, and the series steps see \|e\| <= 5.

Only the step at j = 2 takes digits beyond -5 to 5. The first factor keeps W[2] at or below 10.0 and above -5.2, and e_2 = -round(W / (1 + W/100)) leaves W[3] = 10 (1 + W[2]/100) (W[2] / (1 + W[2]/100) + e_2), whose magnitude stays below 5.47 (at most 5 (1 + W[2]/100) where the rounding changes, the worst being W[2] = 9.29). Every later digit therefore lies in -5 to 5, and an assertion in vdf_elem_log checks it. The table is shared, so it holds row 2 with the digits -9 to 9 and rows 3 to 14 with the digits -5 to 5 for both functions (302 entries), and the series terms cover -5 to 5. The entries keep 44 fraction digits. Each entry is placed at least two digits down in B, so its rounding adds at most 0.5 10^-46 per step, 5e-7 of a unit of digit 36 at the smallest decimal128 result.

Final step
~~~~~~~~~~

The unit hands vdf_round p+2 digits and sticky. Let x be the exact value and x' the datapath value, with \|x' - x\| < b, where b is half a unit of digit p+4 of x'. Under roundTowardPositive, roundTowardNegative and roundTowardZero, the final step adds b to x' and looks at digits p+1 to p+4 of the sum T.

* When they are all zero, T and x lie less than 2b from the p-digit number a below T. The record is a exactly, with sticky clear, the inexact flag raised, the underflow flag raised below 10^emin, and the preferred exponent equal to the record exponent. a is one of the two p-digit neighbours of x.
* Otherwise T and x lie strictly between the same two p-digit numbers. The record is p+2 digits of T with sticky set, and every directed rounding of it equals that of x.

Under roundTiesToEven and roundTiesToAway the record is p+2 digits of x' with sticky set. Rounding to nearest is faithful for any error below half an ulp, and it differs from the correct rounding only when a midpoint lies between x and x'.

Error bounds
~~~~~~~~~~~~

The bounds are in units of digit p+2 of the result. Every path must stay below b = 0.005.

.. list-table::
   :header-rows: 1

   * - Path
     - Term
     - Bound
   * - exp, 10^x
     - (1 - E) L with \|W[J+1]\| <= 5.3 and E of at least 0.1, J = p + 5
     - 0.9 * 5.3 * 10^-(J+1) / 10^-(p+2) = 4.8e-4
   * - exp with k off by one
     - the same term with E in [1, 1.15), J = p + 5
     - 0.15 * 5.3 * 10^-(J+1) / 10^-(p+1) = 8e-6
   * - exp, 10^x
     - series term for c_j from j = 14, j = 8 would suffice in decimal64
     - below 5e-5 in decimal128, 5e-23 in decimal64
   * - exp in decimal128 near 1
     - x^2/2 and the truncation of x
     - below 5e-5
   * - exp, 10^x
     - reduction of m, table rounding, truncation of the E multiples, the repeated step included
     - below 2e-6
   * - ln, log10 with k != 0 or c1 != 1
     - remainder W 10^-(j_end+1), dropped, over a result of at least 0.022
     - below 1e-5
   * - ln, log10 near 1
     - the same remainder over a scaled result of at least 0.95 10^-4
     - 5.6e-4
   * - ln, log10
     - table rounding, the neglected series term, floors in B, truncation of the W multiples
     - below 5e-5

The sum stays below 7e-4, about a seventh of b, so every result is faithful. Under roundTiesToEven a result can be wrong only when x lies within 7e-6 ulp of a midpoint.

Special arguments
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Argument
     - Record
   * - exp or 10^x with \|x\| >= 2 10^4
     - 1 with an exponent beyond the range and sticky set, so that vdf_round overflows or underflows in the operation's direction
   * - exp in decimal128 with an adjusted exponent of -21 or less
     - B = 1 + x, with x truncated at 47 fraction digits, through the final step (x^2/2 is below 5e-41)
   * - exp with \|x\| < 10^-(p+2), 10^x with \|x\| < 10^-(p+3)
     - 1 with sticky for x > 0, p+2 nines times 10^-(p+2) with sticky for x < 0
   * - 10^x of an integer n, log10 of 10^n, ln of 1
     - the exact result with preferred exponent 0
   * - zero, infinity, NaN, negative logarithm argument
     - as in the interface manual

Model check
~~~~~~~~~~~

``dv/unit/elem/elem_model.py`` follows the datapath digit for digit, including the carry-save sums, the estimates and every truncation. It is a design aid and never a source of expected values. Its check draws arguments over the whole range, dense near 0, near 1 and near the overflow and underflow thresholds, adds a fixed list of edge cases, compares with Python's decimal module at 100 digits, and exits with a nonzero status when a bound or the roundTiesToEven target fails.

The figures below come from ``make elem-model`` on commit eb29ae7, which draws 200,000 decimal64 and 50,000 decimal128 arguments for each function from seed 11. All 26 edge cases pass. The placement, carry-chain and final-step cuts of vdf_elem changed no step width, table or truncation, so the model still follows the datapath.

.. list-table::
   :header-rows: 1

   * - Format
     - Function
     - Arguments
     - Largest error (digit p+2)
     - Correct under roundTiesToEven
     - Not faithful
   * - decimal64
     - exp
     - 200,000
     - 4.5e-4
     - 100%
     - 0
   * - decimal64
     - 10^x
     - 200,000
     - 4.5e-4
     - 100%
     - 0
   * - decimal64
     - ln
     - 200,000
     - 5.0e-5
     - 100%
     - 0
   * - decimal64
     - log10
     - 200,000
     - 2.2e-4
     - 100%
     - 0
   * - decimal128
     - exp
     - 50,000
     - 4.5e-4
     - 100%
     - 0
   * - decimal128
     - 10^x
     - 50,000
     - 4.5e-4
     - 100%
     - 0
   * - decimal128
     - ln
     - 50,000
     - 5.0e-5
     - 100%
     - 0
   * - decimal128
     - log10
     - 50,000
     - 2.2e-4
     - 100%
     - 0

The largest \|W\| seen was 5.23 in the antilogarithm and 5.25 in the logarithm, inside the bound of 5.3.

vdf_cvt
-------

vdf_cvt takes one conversion per cycle and presents its rounding record on its output register 3 cycles later, in both timing classes. The record is built in the first stage from the decoded operand a and the raw images of sources a and b. The second and third stages hold no logic and only carry the record to the round entry cycle that issue booked. A flush removes younger records as they enter the unit and as they move into each stage register. A record on the output register in the flush cycle is removed by vdf_round.

vdf_unpack decodes the sources in the source format (``ctl.src_d128``, ``ctl.src_bid``), so a non-canonical source reaches vdf_cvt with the value the standard gives it. The record carries the result format (``ctl.d128``, ``ctl.bid``), and vdf_round writes the result canonically in that format.

.. list-table:: Rounding record from vdf_cvt
   :header-rows: 1

   * - Operation
     - Kind
     - Value
     - ``pref_exp``
     - Controls
   * - convert format (20 to 23)
     - decimal
     - a
     - exponent of a
     - invalid in ``flags`` for a signaling NaN
   * - from integer (24, 25)
     - decimal
     - the integer from lane a, exponent 0
     - 0
     -
   * - to integer (26, 27)
     - integer
     - a
     - 0
     - ``fixed_exp``, ``int_unsigned`` for 27
   * - from packed (28)
     - decimal
     - the 34 packed digits, exponent 0, sign from the sign nibble
     - 0
     - ``data_exc`` for a bad record
   * - to packed (29, 2A)
     - packed
     - coefficient and sign of a, exponent 0
     - 0
     - ``fixed_exp``, ``packed_high`` for 2A

The format conversions need no work of their own. A decimal128 source narrowed to decimal64 reaches vdf_round with up to 34 digits, which rounds it to 16 in the operation's direction and applies overflow, underflow, subnormal results and clamping as for any other result. Because the preferred exponent is the source exponent, an exact conversion keeps its exponent whenever the destination can hold it. A NaN keeps its sign and payload, a signaling NaN is quieted with invalid, and vdf_round trims the payload to the low p-1 digits of the destination.

An integer above 10^16-1 converted to decimal64 is rounded by vdf_round to 16 digits with a positive exponent. A packed record is rounded in the same way, so decimal64 keeps the leading 16 of its 34 digits.

The packed record is checked in the first stage. It is bad when any of the 34 digit nibbles is above 9, when the sign nibble is below A, or when any of bits 127:12 of source b is set. A bad record leaves with ``data_exc`` set and a zero value, so vdf_round reports cause 6 whatever the trap enables and the entry writes nothing at commit. The sign nibbles B and D give a negative value, and a record of zero digits gives a zero with that sign.

A to-packed operation of a NaN or an infinity leaves as a positive zero with invalid raised, so the low register receives the sign nibble C over 31 zero digits and the high register receives zero. With the invalid trap enabled the operation traps with cause 1 and writes nothing.

Timing class
~~~~~~~~~~~~

Every conversion except the two to-integer conversions takes the class of its result format, that is the format named by the opcode for 20 to 23 and the format field for the others. The to-integer conversions are in the decimal128 class for both source formats, because their binary value is formed by the last stage of the shared BCD-to-binary converter in vdf_round. ``op_d128`` returns 1 for opcodes 26 and 27, and assertions in vdf_cvt and vdf_round check that these records arrive with ``d128`` set.

.. list-table:: Conversion latency
   :header-rows: 1

   * - Operation
     - Round latency
     - Dispatch to report
   * - convert to decimal64 (20, 21)
     - 2
     - 9
   * - convert to decimal128 (22, 23)
     - 3
     - 10
   * - to integer (26, 27)
     - 3
     - 10
   * - from integer, from packed, to packed
     - 2 for a decimal64 format field, 3 for decimal128
     - 9 or 10

A decimal128 BID source adds the usual issue cycle per register source beyond the first, which affects only from-packed in format 3.

vdf_bin
-------

vdf_bin converts between binary64 and decimal64 with one exact product, the source coefficient times a scaled constant from a table, and hands vdf_round a rounding record that holds enough digits and a sticky bit to be rounded correctly in every direction. The product is formed on three borrowed passes of the vdf_mul array. The unit has no sequencer. Each stage register holds at most one conversion, and a conversion enters at most every third cycle, which the booking of its passes guarantees and an assertion checks. Its record reaches the output register 15 cycles (``BIN_LAT``) after ``i_valid``.

Stages
~~~~~~

Cycles count from the input cycle ``u``, in which ``i_valid`` presents the unpacked operand.

.. list-table:: vdf_bin stages
   :header-rows: 1

   * - Cycle
     - Work
     - Registered at the end of the cycle
   * - u
     - decimal digit count, table indexes, operand and its digit shift
     - operand (26 digits), shift, both table indexes, operation fields
   * - u+1
     - digit shift of the operand into 34 digits, both tables read, constant select
     - pass register (tag, operand, low constant slice), upper constant slices
   * - u+2 to u+4
     - passes 0, 1 and 2 on ``o_pass``
     - next constant slice into the pass register
   * - u+10
     - product 0 on ``i_pass_prod``
     - its digits 17 to 50
   * - u+11
     - product 1 added
     - digits 17 to 67 of P
   * - u+12
     - product 2 added
     - digits 19 to 80 of P
   * - u+13
     - leading digit, sticky bits
     - digits 30 to 80 of P, leading-digit offset, sticky
   * - u+14
     - window or N, exponent, rounding record
     - output register
   * - u+15
     - ``o_valid`` and ``o_rnd``
     -

The fields that the record needs (``bin_meta_t`` of ``vdf_bin_pkg``: routing fields, direction, sign, class, fine part, table scale and ``check_error``) travel in a shift register beside the datapath. Every datapath register loads only in a cycle in which the stage before it holds a conversion, and the operand and tag of the pass register hold for the three passes.

Operand and table index
~~~~~~~~~~~~~~~~~~~~~~~

Both directions compute P = M' * K+, where K+ is a ``BIN_CONST_DIGITS`` (KD, 48) digit constant rounded up, with the table scale that goes with it. The two tables are generated modules (``vdf_bin_b2d_rom``, ``vdf_bin_d2b_rom``) and are described in the section on the binary64 conversion numerics.

.. list-table:: Operand M' and table index
   :header-rows: 1

   * - Direction
     - M'
     - Index
     - Scale
   * - binary64 to decimal64
     - the coefficient of lane a, m * 2^f (below 10^26), unshifted
     - exp / 32 + 34
     - d
   * - decimal64 to binary64
     - C * 10^(18 - len + f), 18 + f digits
     - c
     - b

For decimal64 to binary64, len is the number of significant digits of C, and the exponent of the leading digit less its minimum, q + len - 1 + 398, is split into 16c + f. The shift of 2 to 32 digits is applied in cycle u+1 by a digit barrel shifter.

Passes and accumulation
~~~~~~~~~~~~~~~~~~~~~~~

Pass k presents the operand as ``o_pass.a`` and constant digits 17k to 17k+16 as ``o_pass.b``, with digits above KD at zero, in cycle u+2+k. vdf_mul returns the 51-digit product p_k eight cycles later, and

P = p0 + p1 * 10^17 + p2 * 10^34.

Digits 0 to 16 of P are those of p0 and are not read, so only digits 17 to 50 of p0 are kept. In u+11 a 34-digit adder (vdf_bcd_add) adds them to the low 34 digits of p1, and the top 17 digits of p1 take the carry by carry select from a compound incrementer (vdf_mul_compound). In u+12 p2 is added to digits 34 and up in the same way. Each stage therefore holds one 34-digit carry chain followed by a multiplexer. Two products of a 34-digit and a 17-digit number sum to less than 10^51, so neither sum carries out of its top slice, and an assertion checks that P has no digit above 80.

Extraction
~~~~~~~~~~

For binary64 to decimal64 the leading digit L of P lies between KD-1 and KD+25, because the coefficient is nonzero and below 10^26 and K+ has exactly KD digits. The record takes the 18-digit window of digits L-17 to L as its coefficient, with exponent d + L - 17. Its sticky bit is set by a nonzero digit from 27 to L-18. Digits 0 to 26 hold the error of the rounded-up constant and are never read. The record has kind decimal and preferred exponent 0, so vdf_round gives an exact result the exponent closest to 0.

For decimal64 to binary64 the record holds N, digits KD to KD+32 of P, as its coefficient, with exponent b and kind binary. Its sticky bit is set by a nonzero digit from 19+f to KD-1, and the digits below 19+f are not read. vdf_round reads the record as (N + phi) * 2^b, where phi lies below 1 and is nonzero when sticky is set. N is at least 5 * 10^16, above 2^55.

The leading digit and both sticky ranges are found in u+13 from prefix ORs of the nonzero digits, and the window is shifted out in u+14.

Special values
~~~~~~~~~~~~~~

.. list-table:: Records of special sources
   :header-rows: 1

   * - Source
     - Record
   * - zero
     - class zero with the source sign, coefficient 0, exponent 0
   * - infinity
     - class infinity with the source sign
   * - quiet NaN
     - class quiet NaN with the source sign, the payload as coefficient when it is below 10^15 and 0 otherwise
   * - signaling NaN
     - as a quiet NaN with class signaling NaN and invalid set in ``flags``

A NaN takes the datapath like a number. Its payload is the operand and the constant is 10^KD, which lies in the third slice, so the payload returns as N. A zero or infinity has operand 0. vdf_round quiets a signaling NaN. A non-canonical decimal64 source arrives decoded by vdf_unpack, so vdf_bin sees the value that the standard gives it.

Flush
~~~~~

Every stage register drops a conversion whose tag is younger than the flush tag (``flushed`` of ``vdf_pkg``). A dropped conversion asks for no further pass and produces no record, and its booked cycles go unused. vdf_mul applies the same test to the pass in each of its stages, so the products of a flushed conversion are dropped there. A product therefore arrives exactly in the cycles in which vdf_bin holds a conversion in stages u+10 to u+12, and an assertion checks both directions. A record on the output register in the flush cycle is removed by vdf_round.

Binary64 conversion numerics
----------------------------

Both conversions multiply the exact source coefficient by a decimal constant that is rounded up, and hand vdf_round a record that is correct for every rounding direction. The constant is chosen by a coarse part of the exponent, and the fine part is applied exactly before the product. The constants have KD = 48 digits (``BIN_CONST_DIGITS``), so the product takes three passes of vdf_mul, with constant digits 0 to 16, 17 to 33 and 34 to 47. The tables are generated by ``rtl/gen_vdf_bin_rom.py`` from the parameters of ``vdf_bin_pkg``.

Exponent split
~~~~~~~~~~~~~~

A finite binary64 source is x = m 2^e with m < 2^53 and e from -1074 to 971. The exponent is split into e = 32c + f with f from 0 to 31, and vdf_unpack forms the coefficient C = m 2^f, which is below 2^84 and so has at most 26 digits. A finite decimal64 source is x = C 10^q with C of len digits. Its leading-digit exponent e10 = q + len - 1 lies from -398 to 384, and e10 + 398 is split into 16c + f with f from 0 to 15. The coefficient is shifted to M' = C 10^(18 - len + f), which has 18 + f digits, so x = M' 10^g with g = 16c - 415.

.. list-table:: Exponent split and tables
   :header-rows: 1

   * - Direction
     - Coarse part
     - Fine part
     - Entries
     - Constant K+
     - Scale
   * - binary64 to decimal64
     - c from -34 to 30, index c + 34
     - binary shift of m by f, 0 to 31
     - 65
     - floor(2^(32c) / 10^d) + 1
     - d = floor(log10 2^(32c)) - 47, from -375 to 241
   * - decimal64 to binary64
     - c from 0 to 48
     - decimal shift of C to 18 + f digits, f 0 to 15
     - 49
     - floor(10^(g+48) / 2^b) + 1
     - b = floor(g log2 10) + 1, from -1378 to 1173

The floor in a binary64 to decimal64 constant has exactly 48 digits, and a decimal64 to binary64 constant lies in (5 10^47, 10^48). An entry holds the constant in BCD and the scale as a 12-bit signed number (``BIN_SCALE_W``), 204 bits in all, so the tables hold 13,260 and 9,996 bits (23,256 bits together). The generator checks the digit counts, the direction of rounding and the scale range.

Product error
~~~~~~~~~~~~~

Every constant is rounded up, K+ = floor(A) + 1 for the exact constant A, so 0 < K+ - A <= 1. The product P = C K+ therefore lies above the exact scaled value X' = C A by at most the coefficient itself.

.. list-table::
   :header-rows: 1

   * - Direction
     - Exact scaled value X'
     - P - X'
     - Digits ignored below the record
   * - binary64 to decimal64
     - x / 10^d
     - in (0, C], C < 2^84 < 1.94e25
     - 0 to 26
   * - decimal64 to binary64
     - x 10^48 / 2^b
     - in (0, M'], M' < 10^(18+f)
     - 0 to 18 + f

A binary64 to decimal64 record is the 18 digits of P from its leading digit, with a sticky bit for the nonzero digits between digit 27 and the window. A decimal64 to binary64 record is N = floor(P / 10^48), at least 5e16 and so at least 56 bits, with a sticky bit for digits 19 + f to 47.

Threshold rule
~~~~~~~~~~~~~~

Let P_t be P with the ignored digits cleared, which is the value the record describes. With T ignored digits and an error bound E, P_t - X' lies in (-10^T, E], and both E and 10^T stay below the threshold D of the direction:

* binary64 to decimal64: D = 1.1e27 in units of P
* decimal64 to binary64: D = 1.1 10^(19+f) in units of P

The rounding boundaries form a grid. In binary64 to decimal64 the grid is every multiple of 50u, where u is the unit of the 18th significant digit of x, and it holds the 16-digit values and their midpoints. In decimal64 to binary64 it is every multiple of h, half a binary64 ulp of the binade of x (2^-1075 in the subnormal range), and it holds the binary64 values and their midpoints. In units of P a grid step is a multiple of 10^27 in the first direction and a multiple of 10^48, at least two units of N, in the second, so P_t and the grid share the digits that the record keeps.

The record is correctly rounded in every direction when every source whose value is not on the grid lies at least D from it.

* A source on the grid has X' on a multiple of 10^T, and P lies less than 10^T above it, so P_t = X'. The record is exact, with sticky clear, and vdf_round sees the exact value or the exact midpoint.
* Any other source has no grid point within D of X', so P_t lies in the same open interval between two grid points as X'. P_t is not on the grid, so the record shows a nonzero digit below the rounding position or sets sticky, and every rounding direction gives the result of x.

In binary64 to decimal64 the window is aligned on the leading digit of P rather than of X'. Every power of ten is on the grid, so P_t and X' lie in the same decade, and the two alignments agree.

Search
~~~~~~

``make bin-search`` runs ``dv/bin_search/search_bin.py``, which proves the rule for every source. It splits the sources into ranges over which the coarse and fine exponents and the grid step are fixed. A binary64 range is one exponent e (at e = -1074, one significand length from 1 to 53 bits) and one decade of x. A decimal64 range is one exponent q, one coefficient length and one binade of x. Over a range the scaled distance to the grid is ||m alpha|| for the source coefficient m and a rational alpha (2^e / 50u, or 10^q / h), where ||y|| is the distance of y to the nearest integer.

The coefficients of a range form an interval m_lo <= m <= m_hi, and the search finds the exact smallest ||m alpha|| over it together with a coefficient that reaches it. With alpha = a/d in lowest terms, a source is on the grid when d divides m. Such sources are rounded exactly, so they are cut out of the interval. The distances to the grid point below and to the grid point above are searched separately, as the smallest values of a m mod d and of -a m mod d. With m = m_lo + k, each is the smallest (s k + t) mod d over 0 <= k <= m_hi - m_lo. Only the first value after each wrap past d can be a minimum, and those values are again a sequence of the same kind modulo s. The search therefore recurses on s and on d - s, whichever is smaller, which halves the number of terms at every level. All arithmetic is on exact integers.

The smallest distance is converted into units of P and divided by D, which gives the margin of the range. The search also checks that P - X' and 10^T stay below D and that the grid steps are whole multiples of the kept digits, as the rule needs. It fails when any range has a margin below 1. The continued-fraction bound over 1 <= m <= m_hi, which ignores the lower end of the range, is computed beside the exact minimum and must not exceed it.

The search is checked against a direct scan ahead of every run. The exact minimum must equal the scanned minimum, and the coefficient found must reach it, over the following intervals:

* every source of the 172 shortest ranges (subnormal significands of up to 14 bits and decimal coefficients of up to 4 digits at nine exponents)
* windows of 16,385 coefficients at both ends of 83 ranges spread over both directions, 166 windows in all

Of these 338 intervals, 62 contain sources on the grid. The 40 closest sources of the short ranges must also come out in the order of the scan, and for 82 of the spread ranges the continued-fraction bound must equal the scanned minimum over 1 <= m <= 2^15.

.. list-table:: Search results (``make bin-search``)
   :header-rows: 1

   * - Direction
     - Ranges
     - Ranges wholly on the grid
     - Worst margin (minimum / D)
     - Continued-fraction bound / D
     - Worst range
     - KD needed
   * - binary64 to decimal64
     - 2,729
     - 3
     - 90.7
     - 30.2
     - e = -704, x near 10^-197
     - 47
   * - decimal64 to binary64
     - 52,966
     - 848
     - 8.4e11
     - 8.4e11
     - q = -165, 16 digits, x near 2^-497
     - 37

Each distance scales by ten per constant digit while the thresholds stay, so the worst margin gives the smallest constant width. Binary64 to decimal64 sets it at 47 digits, and 48 digits leave a factor of 90. Any width from 35 to 51 digits takes three passes. At 47 digits the tables would hold 22,800 bits.

Committed worst cases
~~~~~~~~~~~~~~~~~~~~~

The search writes the 40 sources of each direction that lie closest to the grid to ``dv/tests/cases/bin_worst.txt`` as directed test cases. They are taken best first from a queue that holds every range under its exact minimum. When a source is taken, the rest of its interval is split into the parts below and above it, and each part is queued under its own exact minimum. The lists are therefore the closest sources over all ranges, and the first source of each list is the worst source of the search. A decimal64 value that several coefficient lengths reach is written once.

Each source is checked to be a valid binary64 image or a canonical decimal64 value, and its product is formed with the committed constant to confirm that the record and the exact value lie between the same grid points. A line holds ``b2d`` and the 16 hexadecimal digits of a binary64 image, or ``d2b`` and a decimal64 value as coefficient, ``E`` and exponent. Signs are left to the test.

.. list-table:: Committed worst cases (``make bin-search``)
   :header-rows: 1

   * - Direction
     - Closest source
     - Distance / D
     - Farthest of the 40 (distance / D)
   * - binary64 to decimal64
     - 0x1733E07D2C0CB1E9
     - 90.7
     - 8,126
   * - decimal64 to binary64
     - 3743626360493413E-165
     - 8.4e11
     - 7.7e12

vdf_round
---------

vdf_round takes one record per cycle and presents the result 2 cycles later for decimal64 and 3 for decimal128. Status, compare and illegal records pass through with the same latency. Only the output register is shared between the two latencies.

.. list-table:: vdf_round stages
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - leading digit, choice of the result exponent (precision, preferred exponent, clamping, subnormal range or fixed target), alignment of the coefficient, residues of the two coefficient halves
   * - 2
     - residue compare, rounding increment, overflow and invalid results, flags and trap, DPD encode, decimal64 BID encode, and the binary values of the low 16 and high 18 digits of a decimal128 coefficient
   * - 3
     - decimal128 only: the high part times 10^16 plus the low part, and the BID encode

The trap enables are sampled when the record enters vdf_round. A fixed-exponent target outside the exponent range of the format gives invalid, and ``quiet_inexact`` suppresses the inexact flag in every mode.

Integer and packed results
~~~~~~~~~~~~~~~~~~~~~~~~~~

vdf_round builds the integer result of the to-integer conversions and the packed result of the to-packed conversions. Compare, status read and status write records still pass ``int_val`` through unchanged, and they are told apart from conversions by ``fixed_exp``, which only a conversion sets on an integer record.

.. list-table:: Added work per vdf_round stage
   :header-rows: 1

   * - Stage
     - Integer conversion
     - Packed conversion
   * - 1
     - alignment of the coefficient to exponent 0 in 34 digits, with a record that needs more digits marked too wide
     - none, the coefficient is already at exponent 0
   * - 2
     - rounding increment, range check on the BCD digits, invalid and inexact, first stage of the BCD-to-binary converter
     - result image from the kept digits and the sign
   * - 3
     - second stage of the converter, whose bits 63:0 are the result
     - none

The range check compares the rounded-off digits ``kept`` with a limit chosen by the signedness and the sign. BCD digits order like their nibbles read as a binary number, so a plain binary compare of 136 bits is used. The rounded magnitude is in range when ``kept`` is below the limit, or equal to it with no rounding increment.

.. list-table:: Integer range
   :header-rows: 1

   * - Conversion
     - Sign
     - Largest magnitude
   * - signed (26)
     - positive
     - 9223372036854775807
   * - signed (26)
     - negative
     - 9223372036854775808
   * - unsigned (27)
     - positive
     - 18446744073709551615
   * - unsigned (27)
     - negative
     - 0

A NaN, an infinity, a value too wide for 34 digits and a rounded magnitude out of range raise invalid and return 0x8000000000000000 for signed and 0 for unsigned. A result in range raises inexact when a nonzero digit was dropped. A negative value that rounds to zero converts to 0 in both variants, with inexact when digits were dropped. The result is reported on ``o_opc_int`` also when the operation traps.

A negative signed result is formed without a negate after the converter. The converter takes the nine's complement of the 34 digits and the inverted rounding increment, and its combining sum subtracts 10^34, which yields the two's complement of the magnitude in the low 64 bits.

.. list-table:: Packed result image
   :header-rows: 1

   * - Operation
     - Bits
     - Contents
   * - to packed low (29)
     - 127:4
     - coefficient digits 30 to 0, digit 0 in bits 7:4
   * - to packed low (29)
     - 3:0
     - C for a positive and D for a negative operand, zeros included
   * - to packed high (2A)
     - 11:0
     - coefficient digits 33 to 31
   * - to packed high (2A)
     - 127:12
     - zero

A packed result from a decimal64 operand has zeros above digit 15. The packed kind raises no flag of its own, and it is never tiny. A decimal64-class packed result is the only decimal64-class result whose bits 127:64 can be nonzero, and it is written to the full register.

The two rounding record fields added for these results are listed below.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``int_unsigned``
     - a to-integer conversion gives an unsigned result
   * - ``packed_high``
     - a to-packed conversion gives the high register

Binary64 results
~~~~~~~~~~~~~~~~

A record of kind ``KIND_BIN`` carries the value (N + phi) * 2^exp, where N is the BCD integer in ``coef`` and ``sticky`` is set when the fraction phi, which lies in [0, 1), is nonzero. N is at least 2^53 and below 2^110. vdf_round rounds the value to binary64 in the record's direction and reports the image as an integer result (kind ``KIND_INT``, the image in data bits 63:0 and zeros above). The result leaves 4 cycles after entry, one cycle after a decimal128 result.

.. list-table:: vdf_round stages of a binary64 result
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - N placed in ``kept`` without alignment, biased exponent exp + 1023
   * - 2
     - N loaded into the BCD-to-binary encoder, subnormal shift and tininess bound from the exponent
   * - 3
     - binary N (110 bits) registered from the encoder's combining sum
   * - 4
     - leading one, rounding position, shift, 53-bit increment, overflow and underflow, flags and trap, packing

The stage registers of ``vdf_round_bin`` are listed below. The output register is the one shared by every result of vdf_round.

.. list-table::
   :header-rows: 1

   * - Register
     - Stage
     - Contents
   * - ``pending_r``
     - 2
     - tag, destination, flags, trap enables, datapath check result, direction, sign, class, record sticky, ``bexp``, ``tiny_limit``, ``sub_shift``
   * - ``final_r``
     - 3
     - the same record
   * - ``number_r``
     - 3
     - binary N

Leading one and rounding position
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The leading one L of N is found in 16 groups of 8 bits, and the unbiased exponent of the value is E = exp + L. A result with E of -1022 or more is normal. N is shifted left by 127 - L, so that the 53 bits from the leading one form the significand, the next bit is the round bit and every bit below it goes into sticky.

The position of 2^-1074 depends only on the exponent, so the subnormal path is prepared in stage 2. ``sub_shift`` is -1075 - exp and ``tiny_limit`` is -1022 - exp, both saturated to the 128-bit search span. In stage 4, N is shifted right by ``sub_shift`` and the bits below the round bit are masked into sticky, in parallel with the leading-one search. The result is tiny when L is below ``tiny_limit``, and the tiny flag then selects the subnormal significand, round bit and sticky. The subnormal position can lie above the top of N, in which case the round bit is 0 and N only sets sticky. Because N has at least 54 bits, the normal position always lies inside N.

The record's own sticky is ORed into the sticky bit, so a value between two binary64 numbers is never taken for a midpoint.

Rounding, overflow and underflow
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The round bit, the sticky bit and the last significand bit decide the 53-bit increment in the record's direction. A normal significand that carries out to 2^53 gives a zero fraction and the next exponent. A subnormal significand that reaches 2^52 becomes 2^-1022 (biased exponent 1), which the packing gets by taking the carry bit as the exponent field.

The result overflows when its biased exponent after the carry reaches 2047. It is then infinity under roundTiesToEven, roundTiesToAway and a directed rounding toward the sign's infinity, and 0x7FEFFFFFFFFFFFFF with the sign otherwise, with overflow and inexact. A tiny result raises underflow and inexact when the round or sticky bit is set. The underflow trap is taken for every tiny result, exact or not, as for decimal results. Traps and causes follow the common order of vdf_round.

.. list-table:: Special records
   :header-rows: 1

   * - Class
     - Image
   * - zero
     - the sign in bit 63 and zeros below
   * - infinity
     - 0x7FF0000000000000 with the sign
   * - quiet or signaling NaN
     - the sign, an exponent field of all ones, bit 51 set and the binary value of the BCD payload in bits 50:0

A signaling NaN arrives with invalid already set in the record's flags, and vdf_round adds no flag to a special record.

Encoder sharing
^^^^^^^^^^^^^^^

A binary64 result loads the BCD-to-binary encoder in the cycle after its entry, as a decimal128 BID result and a to-integer conversion do, and reads the binary value in the cycle after that. Issue books one entry per cycle, so the encoder is never loaded by two results in one cycle, and its output always belongs to the record that loaded it in the cycle before. The rounding increment is not applied to the encoder for a binary64 record.

The output register is written 2 cycles after entry by a decimal64 result, 3 cycles after entry by a decimal128 result and 4 cycles after entry by a binary64 result. The exit booking keeps these writers apart, and assertions check that the encoder has one load and the output register one writer per cycle. A flush removes a binary64 result from every stage, as for the other kinds.

Residue checking
----------------

vdf_add and vdf_mul check their coefficient arithmetic with residues modulo 9. Each checked record carries a predicted residue of its coefficient, formed in the pipe from the residues of the input coefficients and from the digits that the pipe drops into sticky. vdf_round forms the residue of the coefficient that it receives, compares the two and reports a mismatch as trap cause 8 (``CAUSE_DATAPATH``). A pipe that finds a failure itself, such as a wrong alignment amount or a carry that fault-free operation cannot produce, sets ``check_error`` in the record. The borrowed passes of vdf_elem and vdf_bin are checked in vdf_mul, and the verdict returns with the product. No cycle is added to any latency or path, because every tree and compare works in a stage that the unit already has. The behaviour at the ports and the coverage are specified in the interface manual (*Datapath check*).

The residue of a coefficient modulo 9 is the sum of its digits modulo 9, so a shift by whole digits leaves it unchanged, and alignment and reduction need a correction only for the digits that they drop. A flip of one bit of a BCD or BCD-4221 digit changes the value by 1, 2, 4 or 8 times a power of ten, which the residue always sees. A residue cannot see a wrong shift of one addend against the other (1 + 0.1 computed as 1 + 1 has the right residue), so the alignment amounts of vdf_add and of the FMA addend are computed a second time from the exponents and the two copies are compared.

Residue tree
~~~~~~~~~~~~

``vdf_residue`` is the only residue tree of the design. It is combinational, with ``NUM_DIGITS`` digits on ``i_digits`` and the residue on ``o_residue`` (``residue_t`` of ``vdf_pkg``, 4 bits, values 0 to 8). With ``CODE_4221`` clear a digit counts with its 4-bit binary value, so a BCD digit above 9 moves the residue by its value. With ``CODE_4221`` set a digit counts with its weights, 4 b3 + 2 b2 + 2 b1 + b0, which a few gates turn into a binary value from 0 to 9.

The digit values are summed modulo 63 in 6-bit words by levels of 3:2 carry-save adders. Because 2^6 is 1 modulo 63, the carry word of a level is rotated by one bit, its top bit entering at bit 0, and no word grows. The last two words are added in a 7-bit adder whose carry is added back at bit 0, which gives a value from 0 to 63. Since 63 is a multiple of 9 and 8 is -1 modulo 9, the residue is the low three bits of that value less its high three bits, taken modulo 9.

``vdf_residue_pkg`` holds the functions on single residues and digits.

.. list-table:: Functions of vdf_residue_pkg
   :header-rows: 1

   * - Function
     - Result
   * - ``mod9_fold``
     - a value from 0 to 17 reduced to 0 to 8 by one conditional subtraction of 9
   * - ``mod9_add``, ``mod9_sub``
     - sum and difference of two residues
   * - ``mod9_neg``
     - 9 - a, and 0 for 0
   * - ``mod9_mul``
     - product of two residues, folded as its low three bits less the bits above them
   * - ``bcd_digit_residue``
     - residue of one BCD digit by its binary value
   * - ``code4221_digit_residue``
     - residue of one BCD-4221 digit by its weights

Record fields
~~~~~~~~~~~~~

Three fields of the rounding record carry the check.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``check``
     - the record carries a prediction, so vdf_round compares the residue of ``coef`` with ``residue`` and applies the length rule to ``sticky``
   * - ``residue``
     - predicted residue of ``coef`` over all 36 digits as sent, where a digit above 9 counts with its binary value, defined only when ``check`` is set
   * - ``check_error``
     - the pipe found a failure, which gives cause 8 whatever ``check`` is

vdf_add and vdf_mul set ``check`` on every decimal record whose result is a finite number or zero. ``rounding_record`` clears all three fields, so the records of NaN and infinity results, compare, status and illegal records, and every record of vdf_div, vdf_cvt, vdf_elem and vdf_bin have ``check`` clear. ``check_error`` can be set on any record of vdf_add (decimal and compare records), vdf_mul, vdf_elem and vdf_bin.

Add pipe
~~~~~~~~

The residues of the coefficients of a and b are formed on the pipe input in stage 1 and are swapped with the coefficients into ``s1_hi_residue_r`` and ``s1_lo_residue_r``. An operation that passes one operand through the datapath puts that operand's residue on the high side (0 for a zero pass) and 0 on the low side.

In stage 2, vdf_align forms the residue of the low-operand digits that its shift folds into sticky, all 34 digits when the shift reaches 36. The residue of the digits kept is then the low residue less the dropped residue. With h for the high residue, k for the kept low residue and s for the sticky bit, the record is predicted as follows.

.. list-table:: Predicted residue of a vdf_add record
   :header-rows: 1

   * - Operation
     - Record residue
     - Sign of the result
   * - effective addition
     - h + k
     - high operand
   * - effective subtraction with a carry out
     - h - k - s
     - high operand
   * - effective subtraction without a carry out (negative difference)
     - k - h
     - low operand
   * - minimum, maximum
     - residue of the chosen operand
     - chosen operand
   * - copy, negate, abs, quantize, rescale, round to integral
     - residue of a
     - set by the operation
   * - compare
     - none (integer record)
     -

An effective subtraction with sticky set leaves out the +1 of the ten's complement, and the prediction subtracts s to follow it. In decimal64, 1234567890123456 - 0.001 moves the subtrahend wholly into sticky and gives the record 123456789012345599, whose residue is 3 - 0 - 1 = 2. A negative difference never has sticky set, because the low operand drops digits only when the high operand already reaches the top of the window. Minimum and maximum take the unshifted low coefficient or the shifted high coefficient, with the low or high residue. Quantize, rescale and round to integral pass a unchanged, and vdf_round rounds it to the target exponent after the compare.

The adder output is checked for every operation. In stage 3 the expected residue of the adder sum with its carry out is registered in ``s3_adder_residue_r``, h + k for an effective addition and h - k + 1 - s for an effective subtraction, whose addend is the nine's complement with the carry-in set when sticky is clear. The sum and carry are registered beside the compare result in ``s3_adder_sum_r`` and ``s3_carry_r``, and in stage 4 a tree of 36 digits forms the residue of the sum, adds the carry (of weight 10^36, which is 1 modulo 9) and compares. The subtraction of compare, minimum and maximum is therefore checked as a subtraction, whatever operand its sign picks. A fault that changes the sign would otherwise pick the wrong operand with the right residue (in decimal64 max(5, 3), bit 2 of the lowest digit of the difference flipped turns 5 into 1 and picks 3).

The alignment amount is computed a second time in stage 2 from the exponent registers of stage 1, by a subtraction of ``s1_lo_exp_r`` from ``s1_hi_exp_r`` apart from the stage 1 difference. It saturates at 72 like the first copy and is 0 when ``s1_hi_coef_r`` is zero, which vdf_align detects from the leading-zero count instead. It is compared with the sum of the two shifts that vdf_align applies.

.. list-table:: Failures found in vdf_add
   :header-rows: 1

   * - Stage
     - Signal
     - Condition
   * - 2
     - ``align_error``
     - ``shift_hi`` + ``shift_lo`` differs from the second alignment amount, or the exponent gap is negative with a nonzero high coefficient
   * - 2
     - ``hi_cut``
     - a nonzero high digit is shifted to or above the top of the window
   * - 3
     - ``sticky_error``
     - sticky is clear and the dropped residue is not 0
   * - 4
     - ``adder_error``
     - the residue of ``s3_adder_sum_r`` plus ``s3_carry_r`` differs from ``s3_adder_residue_r``
   * - 4
     - ``carry_error``
     - an effective addition carries out of the window
   * - 4
     - ``negate_error``
     - a negative difference has sticky set, or its ten's complement carries out (the adder sum was zero)
   * - 4
     - ``sign_error``
     - the effective operation of an add or subtract differs from that of the operand signs

The stage 2 and stage 3 failures are collected in ``s2_check_error_r`` and ``s3_check_error_r``. In stage 4 all of them set ``check_error`` of a decimal or compare record, and the record takes its predicted residue. A decimal128 record keeps both fields through the extra register. Status and illegal records carry neither.

Multiplier
~~~~~~~~~~

vdf_mul forms the residues of the coefficients of a, b and c on the pipe input in stage 1 and records the prediction in the operation fields that travel beside the array (``mul_op_t`` of ``vdf_mul_pkg``).

.. list-table:: Check fields of mul_op_t
   :header-rows: 1

   * - Field
     - Meaning
   * - ``owner``
     - ``OWNER_ELEM`` or ``OWNER_BIN`` for a borrowed pass
   * - ``check``
     - the result is a finite number or zero
   * - ``prod_residue``
     - r(a) r(b) by ``mod9_mul``, for a borrowed pass the product of the residues of its 34-digit and 17-digit inputs
   * - ``side_residue``
     - r(c) of an FMA with ``check`` set, otherwise 0
   * - ``check_distance``, ``check_prod_is_hi``
     - second copy of the addend alignment amount and of the side of the product
   * - ``check_error``
     - failures found so far

``prod_residue`` is formed for every multiply and FMA, so the array checks below also cover a pass whose result is a NaN or an infinity. The second addend alignment is computed in stage 1 as a.exp - c.exp + b.exp, apart from the exponent sum and the difference that set the shifts. Its magnitude saturates at 140 digits like the first copy, and it is 0 with the product high for a multiply. It travels through the array and is compared in stage 5 (see *Sum checks*).

A decimal128 operation keeps a, the low 17 digits of b and its fields in ``hold_a_r``, ``hold_b_r`` and ``hold_op_r`` for its second pass. These registers hold data of one operand after its residue was taken, and a flip there changes the product by a multiple of the other operand, which the product residue misses for about one operand in nine. ``hold_parity_r`` therefore takes an even-parity bit per digit (51 bits) with them. In the second cycle, when the held digits enter the array, every digit is checked against its parity bit and for a value above 9, and a failure is ORed into ``check_error`` of the low pass.

A borrowed pass takes its residues from two trees on the output of the pass multiplexer and leaves ``check`` clear. Its ``owner`` selects the valid bit of the delay line at the array output. The array verdict, which includes the product residue check, is registered in ``pass_error_r`` beside the product and moves with it through the four delay registers. Where the product leaves, the residue of ``pass_prod_r`` (51 digits) is compared again with ``pass_residue_r``, so the verdict also covers the delay line. ``o_pass_error`` is the OR of the two and is set only with ``o_pass_valid`` or ``o_bin_pass_valid``, in s+8 for a pass that enters in cycle s. The compare is not registered, so the verdict costs no cycle, and it sits in the output budget of the port. ``o_pass_error`` is therefore the only output of vdf_mul that is not driven by a register.

Array checks
^^^^^^^^^^^^

In stage 1 an even-parity bit is formed for every digit of the four multiples (35 digits in BCD-4221) and of the multiplier digits, from the values that the multiples registers take. Each sub-tree registers the parity bits with its copy of the multiples and its six multiplier digits. In stage 2 the sub-tree checks every registered digit against its parity bit and flags a multiplier digit above 9 (bit 3 with bit 2 or bit 1). These registers need a check of their own for the reason given for the hold registers (3 x 6 with bit 3 of the multiplier digit 6 flipped selects no multiple, and r(3) r(6) is 0).

A carry-save adder (``vdf_mul_csa``) raises ``o_overflow`` when the weight-5 bit of its top recoded carry is set, which it would otherwise drop. Every vector of the tree stays below the product, so this bit is never set in fault-free operation, and ``vdf_mul_tree`` ORs it over all levels. The overflow of the sub-tree levels joins the parity failures in stage 2 and is registered in ``tree_error_r``, and the overflow of the last four levels is taken in stage 3.

A high pass ends in stage 3. Its product is below 10^51, so a nonzero digit at or above digit 51 of either product vector is cut by the merge registers and is an error. The high pass's failures (``tree_error_r``, the overflow of the last levels and the merge cut) are kept in ``merge_error_r`` and join the low pass in the next cycle with the merged vectors. In stage 4 the carry out of the high 34-digit adder is an error, because the product is below 10^68.

In stage 5 a tree of 68 digits forms the residue of ``prod_r`` and compares it with ``prod_residue``. A borrowed product with a nonzero digit at or above digit 51 is an error as well. The failures of a pass are registered in ``tree_error_r``, ``add_error_r`` and ``prod_error_r`` beside the pass, and all of them reach ``check_error`` of the array output with it. A single pass carries them into the sum, and a borrowed pass into its verdict. A decimal128 operation is compared once, at the end of its low pass, whose product is the full product, and the hold check and the failures of its high pass travel with that low pass.

Sum checks
^^^^^^^^^^

``vdf_mul_sum`` carries the prediction through the addition of product and addend. The higher term takes the residue of its source, ``prod_residue`` for the product and ``side_residue`` for the addend, and the lower term the other. In stage 5 a tree of 70 digits forms the residue of the digits of the lower term that alignment drops into sticky, and the shifts are compared with the second copy of the alignment amount. The expected amount is 0 when the higher term is zero in the data, so the copy needs no digit count.

In stage 6 both predictions are formed, with h for the residue of the higher term, k for the kept residue of the lower term and s for the sticky copy. They are h + k for an effective addition, h - k - s for a non-negative difference and k - h for a negative one, and the non-negative and negative predictions are registered side by side. The non-negative difference reads ``align_sticky_r`` rather than ``align_plus_r``, which selects the incremented sum, so a flip of either moves the record away from its prediction. In stage 8 the sign of the sum picks one prediction into ``norm_residue_r``. In stage 9 the reduction to 36 digits folds the digits below them into sticky, a tree of 70 digits forms their residue, and the record residue is ``norm_residue_r`` less that residue.

.. list-table:: Failures found in vdf_mul_sum
   :header-rows: 1

   * - Stage
     - Signal
     - Condition
   * - 5
     - ``align_error``
     - ``shift_hi`` + ``shift_lo`` differs from ``check_distance``, or ``prod_is_hi`` from ``check_prod_is_hi``
   * - 6
     - ``window_spill``
     - decimal64 only: a nonzero digit of the higher term above the low 35 digits, or a high half of the lower term that is not all nines (after the complement) for a subtraction or all zeros for an addition
   * - 8
     - ``carry_error``
     - an effective addition carries out of the window
   * - 9
     - ``cut_error``
     - a nonzero digit above the 36 digits kept by the reduction

These failures are taken only for records with ``check`` set. ``check_error`` of the record is the OR of the array failures and these. An error in the leading digit count ``norm_lead_r`` that shortens the reduction leaves digits above the 36 kept and gives ``cut_error``. One that lengthens it moves coefficient and exponent together and keeps the residue. The record still rounds correctly while it keeps p+1 digits, and the length rule of vdf_round catches a shorter one.

Pass verdicts
~~~~~~~~~~~~~

vdf_elem sets ``pass_error_r`` when a product that it takes arrives with ``i_pass_error``, and clears it when an operation is accepted or flushed. The record carries ``check_error`` as ``pass_error_r`` ORed with the verdict of the current cycle, so a failed verdict that arrives in the cycle in which the record is registered is not lost.

vdf_bin carries ``check_error`` in its stage record (``bin_meta_t``). The verdict on the product bus is ORed into the stage record in u+10, u+11 and u+12, the cycles in which the products of the conversion's three passes arrive, and only one conversion is in these cycles at a time. The stage record therefore holds the verdicts of all three passes in u+13, and the rounding record built in u+14 takes them. Every datapath register of vdf_bin, the stage records included, loads only in a cycle in which the stage before it holds a conversion, so it keeps its conversion's data until the next conversion arrives.

Compare in vdf_round
~~~~~~~~~~~~~~~~~~~~

In stage 1 two trees of 18 digits form the residues of the low and high halves of ``i_rnd.coef`` as received. They are registered with the prediction and the failure flag in the check fields of the first-stage record (``rnd_check_t`` of ``vdf_round_pkg``), which keeps the trees off the paths of stage 1. The failure flag is set by ``check_error`` and by the length rule. In stage 2 the sum of the two residues modulo 9 is compared with the prediction of a checked record, in time for the cause of the report.

The length rule flags a checked record whose sticky bit is set but whose coefficient has p or fewer significant digits (p = 16 or 34). A zero-class record is exempt, because rounding ignores its sticky bit. The rule catches a wrong reduction shift, which the residue cannot see (decimal64 3333333333333333 x 1500000000000000 with a flip that turns the leading digit count 31 into 63 keeps 4999 with sticky at exponent +27).

A failed record traps with cause 8 ahead of every other cause, whatever the trap enables, so the causes are taken in the order 8, 7, 6, 1, 2, 3, 4, 5. A binary64 record takes the failure into ``pending_r`` in its stage 2 and the cause in stage 4, with the same order. At commit the trap is handled like any other (see *Status register and traps* in the interface manual).

Checked registers
~~~~~~~~~~~~~~~~~

The RTL has no port, parameter or macro for fault injection. A testbench flips these registers by hierarchical reference while the valid bit and tag of the same stage name the operation that holds them, and the interface manual (*Datapath check*) states what a flip in each group may do. The fields of ``hold_op_r`` belong to the same groups as those of the records in vdf_mul_array.

.. list-table:: Checked registers
   :header-rows: 1
   :widths: 15 15 70

   * - Unit
     - Group
     - Registers
   * - vdf_add
     - digit
     - ``s1_hi_coef_r``, ``s1_lo_coef_r``, ``s2_hi_r``, ``s2_addend_r``, ``s2_lo_coef_r``, ``s3_sum_r``, ``s3_adder_sum_r``, ``coef`` of ``s4_rnd_r`` and ``out_rnd_r``
   * - vdf_add
     - residue or parity
     - ``s1_hi_residue_r``, ``s1_lo_residue_r``, ``s2_hi_residue_r``, ``s2_lo_residue_r``, ``s2_dropped_residue_r``, ``s3_hi_residue_r``, ``s3_lo_residue_r``, ``s3_adder_residue_r``, ``residue`` of ``s4_rnd_r`` and ``out_rnd_r``
   * - vdf_add
     - alignment
     - ``s1_dist_r``, ``s1_hi_lz_r``, ``s1_hi_exp_r``, ``s1_lo_exp_r``
   * - vdf_add
     - selection
     - ``s1_a_is_hi_r``, ``s2_a_is_hi_r``, ``s1_eff_sub_r``, ``s2_eff_sub_r``, ``s3_eff_sub_r``, the ``hi_sign`` and ``lo_sign`` registers of stages 1 to 3
   * - vdf_add
     - control
     - ``s2_carry_in_r``, ``s2_sticky_r``, ``s3_sticky_r``, ``s3_carry_r``, ``s2_check_error_r``, ``s3_check_error_r``, ``check`` and ``check_error`` of ``s4_rnd_r`` and ``out_rnd_r``
   * - vdf_hold
     - digit
     - ``coef`` of every ``slot_rnd_r``
   * - vdf_hold
     - residue or parity
     - ``residue`` of every ``slot_rnd_r``
   * - vdf_hold
     - control
     - ``check`` and ``check_error`` of every ``slot_rnd_r``
   * - vdf_mul
     - digit
     - ``hold_a_r``, ``hold_b_r``, ``pass_prod_r``
   * - vdf_mul
     - residue or parity
     - ``hold_parity_r``, ``pass_residue_r``
   * - vdf_mul
     - control
     - ``pass_error_r``
   * - vdf_mul_subtree
     - digit
     - ``once_r``, ``twice_r``, ``quad_r``, ``five_r``, ``multiplier_r``
   * - vdf_mul_subtree
     - residue or parity
     - ``once_parity_r``, ``twice_parity_r``, ``quad_parity_r``, ``five_parity_r``, ``multiplier_parity_r``
   * - vdf_mul_array
     - digit
     - ``tree_sum_r``, ``tree_double_r``, ``merge_sum_r``, ``merge_double_r``, ``add_low_r``, ``add_sum_high_r``, ``add_double_high_r``, ``prod_r``, and ``side_coef`` of ``multiples_op_r``, ``tree_op_r``, ``add_op_r`` and ``prod_op_r``
   * - vdf_mul_array
     - residue or parity
     - ``prod_residue`` and ``side_residue`` of ``multiples_op_r``, ``tree_op_r``, ``add_op_r`` and ``prod_op_r``
   * - vdf_mul_array
     - alignment
     - ``shift_hi``, ``shift_lo``, ``check_distance`` and ``check_prod_is_hi`` of the same records
   * - vdf_mul_array
     - selection
     - ``owner``, ``prod_is_hi`` and ``eff_sub`` of the same records, ``multiples_kind_r``, ``tree_kind_r``
   * - vdf_mul_array
     - control
     - ``add_carry_r``, ``tree_error_r``, ``merge_error_r``, ``add_error_r``, ``prod_error_r``, ``check`` and ``check_error`` of the same records
   * - vdf_mul_sum
     - digit
     - ``align_x_r``, ``align_y_r``, ``low_sum_r``, ``low_sum_plus_r``, ``low_x_high_r``, ``low_y_high_r``, ``wide_sum_r``, ``wide_sum_plus_r``, ``norm_magnitude_r``, ``coef`` of ``out_rnd_r``
   * - vdf_mul_sum
     - residue or parity
     - ``align_dropped_residue_r``, ``low_positive_residue_r``, ``low_negative_residue_r``, ``wide_positive_residue_r``, ``wide_negative_residue_r``, ``norm_residue_r``, ``residue`` of ``out_rnd_r``
   * - vdf_mul_sum
     - selection
     - ``prod_is_hi``, ``eff_sub``, ``hi_sign`` and ``lo_sign`` of ``align_op_r``, ``low_op_r``, ``wide_op_r`` and ``norm_op_r``
   * - vdf_mul_sum
     - control
     - ``align_plus_r``, ``align_sticky_r``, ``low_plus_r``, ``low_sticky_r``, ``low_carry_r``, ``low_carry_plus_r``, ``wide_plus_r``, ``wide_sticky_r``, ``wide_carry_r``, ``wide_carry_plus_r``, ``norm_lead_r``, ``norm_sticky_r``, ``norm_negative_r``, ``check`` and ``check_error`` of the stage records and of ``out_rnd_r``
   * - vdf_elem
     - control
     - ``pass_error_r``
   * - vdf_bin
     - control
     - ``check_error`` of ``meta_r``
   * - vdf_round
     - residue or parity
     - ``low``, ``high`` and ``predicted`` of ``align_r.ctl.check``
   * - vdf_round
     - control
     - ``compare`` and ``flagged`` of ``align_r.ctl.check``

Limits
~~~~~~

The check covers the coefficient path of vdf_add and vdf_mul, every borrowed pass, both alignment amounts and the record up to the compare in vdf_round. The parts that it leaves out, among them the exponents, the control logic, the unpack decoders, the datapaths of vdf_div, vdf_elem, vdf_cvt and vdf_bin, and the rounding increment and encoders of vdf_round, are listed in the interface manual (*Datapath check*). An error that is a multiple of 9, such as a wrong multiple selected by the selection logic for an operand of residue 0, is not detected.

vdf_retire
----------

The CB holds every issued operation in program order from issue to commit. Its depth is the parameter ``CB_ENTRIES``. ``o_cb_room`` is registered. A result from vdf_round sets its entry done, unless the entry is removed by a flush in the same cycle.

vdf_retire answers each source with the youngest valid CB entry that writes its register (``o_cb_sb``), while the register file is read at the same address (``o_rf_data``). Age is counted forward from the tail register, as in the LSQ. A valid entry with a destination is the latest writer of that register when no younger valid entry writes it. The latest writers depend on the entry registers and the tail register alone, so they are decoded off the lookup path, and the path from ``i_src_reg`` to ``o_cb_sb`` is one 5-bit register compare, an AND with the latest bit and the data multiplexer.

The register file ``vdf_regfile`` is 32 registers of 128-bit flops with three operand read ports, two store read ports and two write ports. When both write ports name one register, port 1 (the younger commit) wins. It is built from four 32-bit slices (``vdf_regfile_slice``) with the same ports, each a layout partition, in which the write ports end at the flops and the read ports are multiplexers from them. The rest of vdf_retire is laid out as ``vdf_retire_glue``.

Each commit lane is matched to the oldest uncommitted CB entry or the oldest uncommitted LSQ entry (``i_lsq_head``). Lane 1 is matched against what lane 0 left. A CB commit writes its destination and ORs its flags into the status register, a status write replaces the status register, and a trapping entry writes nothing, records its cause and tag in the status register and raises ``o_trap_valid`` in the next cycle. An LSQ load commit writes its data, and an LSQ store commit reads its register for the LSQ (``o_lsq_store_data``). The store in lane 1 takes lane 0's same-cycle write when it names the same register, and the store in lane 0 reads the register file as it was. A flush removes every younger CB entry.

vdf_lsq
-------

The LSQ holds 16 loads and stores in program order. ``o_mem_ready`` is registered. Load data is matched by tag among the loads waiting for it, and unknown tags are dropped. The data of a 64-bit load is written with zeros in bits 127:64, and a 64-bit store leaves with zeros in bits 127:64 of ``o_st_data``. A load reports on the load completion lane in the cycle after its data arrives. ``o_head`` offers the two oldest uncommitted entries. A committed load leaves the queue, and a committed store keeps its entry, with the data from ``i_store_data``, until the load-store unit takes it. Committed stores leave in commit order on ``o_st_*``, which are registered. The output register is loaded only from stores committed in an earlier cycle, so a store is offered no earlier than the second cycle after its commit. A flush removes every younger uncommitted entry and never a committed store.
