Verification
============

The RTL is checked against a reference model at three levels. A top-level testbench drives ``vdf_top`` through a model of the core. Control testbenches drive vdf_issue, vdf_retire and vdf_lsq with modelled pipes, and unit testbenches drive the datapath units alone. Formal proofs, a netlist simulation, coverage and mutants complete the checks.

Reference model
---------------

The reference model in ``dv/model`` is C code with its own arbitrary-precision decimal arithmetic. It was written from the interface manual and is called over DPI. ``make model-check`` compares it with Python's decimal module. The binary64 conversions are checked against ``create_decimal_from_float`` of a 16-digit context with its flags, and against exact fractions rounded to binary64 in each direction by the check's own function. Every finite nonzero source is checked a second time against exact fractions, rounded to binary64 between the two neighbours that ``float()`` and ``nextafter`` give and to decimal64 by integer division at the 16-digit quantum. The rows and examples of the binary64 conversions in the interface manual are checked as written in both encodings, and so are the sources of ``dv/tests/cases/bin_worst.txt`` with both signs in every direction. The run fails when its cases miss a class, a direction, a trap cause or a listed kind of source, such as a non-canonical declet, a BID coefficient above 10^16-1, a trimmed NaN payload, or an overflow in each direction with each sign. The check takes its DPD table from the same source as the model (both from the standard), and it checks tininess of exact results through Python's Subnormal signal. It is not in CI, because it checks the model rather than the RTL, and the model changes seldom.

Top-level testbench
-------------------

``dv/top`` holds the top-level testbench. Its core model dispatches on both lanes, returns load data out of order and applies store backpressure. It also commits, traps, flushes and resets in mid-traffic. A scoreboard checks each report, register write, store and status-register value against the reference model.

For exp, ln, log10 and 10^x the scoreboard accepts exactly the three results that the interface manual allows (the operation's direction, toward negative and toward positive infinity, each with its own flags). The value of an elementary result is seen only in its register write at commit, because the report carries no value. The reports of operations that read such a result are checked at that commit.

The status register is compared with the model in each cycle. The cause and tag of a trap must therefore be in it in the cycle after the trapping commit. This is also the cycle in which ``o_trap_valid`` must carry that tag and cause.

Bound assertions check the following rules in each test:

* An accepted tag completes once or is flushed.
* Registers and flags change only at commit.
* The status register holds the cause and tag on ``o_trap_tag`` and ``o_trap_cause`` whenever ``o_trap_valid`` is high.
* A result written to the register file is canonical.

A monitor bound to vdf_top (``dv/top/vdf_elem_bound.sv``) holds each elementary operation of each top-level test to the cycles in vdf_elem that the interface manual allows under any traffic for its function and format. It counts from ``i_valid`` to ``o_valid`` of vdf_elem and fails the test when an operation takes longer.

The core model makes no random flush while a remainder is in flight, and its watchdog then allows 15,000 cycles without progress. A remainder at a large exponent difference runs for thousands of cycles, and random flushes would remove and dispatch it again without end. Flushes reach a remainder in vdf_div only where a test places them (``top_div_flush_finish``, ``top_stress`` and the flushes that a test sets on an operation).

For operations younger than an operation that is expected to trap, the scoreboard checks only the tags of the reports, because those operations are flushed afterwards.

Control and unit testbenches
----------------------------

``dv/ctrl`` tests vdf_issue, vdf_retire and vdf_lsq with modelled pipes, including the cases raised in the design review. vdf_unpack, vdf_round, vdf_mul, vdf_div, vdf_elem and vdf_bin have unit testbenches in ``dv/unit``. Their expected values come from Python's decimal module, Python integers and exact fractions. The vdf_bin testbench answers the borrowed passes with the exact product eight cycles later and rounds every record in all five directions against the exact value.

``dv/unit/elem/elem_model.py`` is a bit-accurate model of the elementary datapath. It checks the error bounds of the datapath design and is never a source of expected values. ``make elem-model`` runs it on 200,000 decimal64 and 50,000 decimal128 arguments of each function against Python's decimal module. The run fails when an error bound, a faithful result or the roundTiesToEven target is missed. The microarchitecture manual gives its results (*Elementary function numerics*, *Model check*). The model runs in no test of ``dv/tests.txt``, because ``make test`` and ``make accuracy`` check the RTL itself against the reference model.

Corner cases
------------

The corner cases of the requirements each have a named test.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``top_fma_cancel``
     - An FMA whose product cancels the addend, in each direction, both formats and both encodings.
   * - ``top_fma_noncanon``
     - Non-canonical encodings in a, b, c and all three.
   * - ``top_elem_thresholds``
     - exp and 10^x either side of the overflow, subnormal and underflow-to-zero thresholds, in each direction.
   * - ``top_corners``
     - Quantize to an out-of-range exponent.
   * - ``top_div_flush_finish``
     - A flush on the cycle the divider finishes and on the cycles around it, with the flush tag just older and just younger.
   * - ``top_reset1``
     - Reset held for exactly one cycle while each pipe is busy, loads wait for data and stores are held by backpressure. Offers during reset must be refused, and both lanes, or either alone, must transfer in the first cycle after it.
   * - ``top_edges``
     - Load data in the cycle of the flush that removes its load, and in the load's own dispatch cycle. The unit must drop both, and the tag and the load must complete later. An illegal operation of each format must report at the decimal64 latency of the add pipe.
   * - ``top_trap_timing``
     - Traps of each cause in commit lane 0 with no commit in lane 1 nearby, with one in the cycle before and with one within three cycles after, and in lane 1 beside an older commit. Traps right after the flush of another trap and status reads right after a trap are included. The test fails when any cause misses any of these cases.

Elementary operations under traffic
-----------------------------------

``top_elem_contention`` issues each elementary function in both formats and encodings into a decimal64 FMA stream, a decimal128 multiply stream and the random add and FMA mix. ``top_elem_worst`` places multiplies and adds where the booking rules make each borrowed pass and the result request wait longest, swept over all alignments. Both tests fail when an elementary operation takes more than 48 or 100 cycles in vdf_elem. Assertions in vdf_elem and vdf_top check the same bound in each test that runs an elementary operation. Before the borrowed passes and the result pair were booked ahead, ``top_elem_worst`` measured 55 and 60 cycles for ln and log10 in decimal64.

``top_elem_forward`` dispatches a reader in the cycle after exp, ln, log10 or 10^x, in both formats and encodings. The readers are an add, a multiply, an FMA with the result in each operand position, a divide, a compare, exp and 10^x, and the result is also stored on the memory lane. The core model issues these readers without waiting. It derives their expected values again from the value written at commit and checks the reports that came earlier at that point. Half of the producers are held from commit until their readers have reported, which must happen. Flushes remove a producer while its readers wait, or remove readers whose checks wait.

``top_elem_random`` places such readers behind two in five of its elementary operations.

Binary64 conversions
--------------------

The tests of the binary64 conversions run every case in both decimal encodings and, unless stated, in all five rounding directions (``top_bin_latency``, ``top_bin_fma_mix`` and the tests from ``top_bin_reset`` to ``top_bin_traffic`` draw the direction and encoding at random), and the scoreboard checks the report, the register write or integer result and the flags against the reference model.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and check
   * - ``top_bin_directed``
     - The sources closest to a rounding boundary from ``dv/tests/cases/bin_worst.txt``, exact values and exact midpoints, every coefficient length, binary64 subnormals and the normal and subnormal boundary, overflow to binary64, the extremes of each format, zeros, infinities, NaNs whose payload fits and does not, non-canonical DPD and BID sources, and decimal128 formats and undefined rounding fields, which must be illegal. It also takes every exact midpoint class that one format can hold of the other (decimal64 values c 10^q with c 5^q odd between 2^53 and 2^54, and binary64 values m 2^-j whose 17-digit expansion ends in 5), the 16-digit decimals just below each power of two from 2^-110 to 2^160 and the binary64 values at and below powers of ten, which must round up into the next binade or decade in the directions that round up and never toward zero, and the overflow and normal thresholds with both signs.
   * - ``top_bin_exponents``
     - Every binary exponent from -1074 to 971 and every decimal exponent of the leading digit from -398 to 384, so every coarse and fine part of both tables.
   * - ``top_bin_subnormal``
     - Decimal64 values at and between the binary64 subnormal values.
   * - ``top_bin_encoder``
     - Conversions to binary64 that enter vdf_round one cycle after a decimal128 BID result or a decimal128 to-integer conversion, which the observation points must show, with both results checked.
   * - ``top_bin_length``
     - Every coefficient length, coefficients such as 1000 and 9999 at one exponent, and 16-digit coefficients around the normal and subnormal boundary.
   * - ``top_bin_random``
     - Directed phases first: each trap that a conversion can take under seven sets of trap enables, every direction and both encodings, dynamic rounding against the same direction in the rounding field, and a conversion flushed in every cycle from its dispatch to its report. Then both conversions among adds, FMAs, elementary operations and loads, with flushes, an enabled inexact trap and a reset in mid-traffic.
   * - ``top_bin_latency``
     - The cycles in vdf_bin and vdf_round and from dispatch to report, the spacing of independent conversion streams, and FMA streams with conversions against a model of the booking rules of the interface manual.
   * - ``top_bin_fma_mix``
     - An FMA stream with a conversion in every fourth item, which must take no more cycles than the array cycles of its operations. It fails and is listed as a known failure.
   * - ``top_bin_reset``
     - A one-cycle reset from 1 to 26 cycles after the dispatch of a conversion of either direction, with multiplies, an exp and a status write in flight, and with commits, a flush and load data on the ports in the reset cycle, which must be ignored. Conversions with dynamic rounding, a load and a multiply are taken in the first cycle after reset, and a conversion from binary64 taken then must report 21 cycles after its dispatch.
   * - ``top_bin_forward``
     - A conversion to binary64 whose source is the result of a conversion from binary64, an add, multiply, FMA, divide, exp, decimal128 add, conversion from decimal128 or from an integer, or a load, in flight or held uncommitted for 25 cycles, with up to four operations between them. A conversion to binary64 that names the register as its destination between a load and its readers must leave the value of the load.
   * - ``top_bin_store``
     - Commit pairs of a conversion and a store, a load or another conversion of one register in both lane orders, and conversions that trap in lane 1 beside a store. The store must take the value that the ordering rules of the interface manual give.
   * - ``top_bin_flush``
     - A flush in every cycle from the dispatch of a conversion to two cycles after its report, which removes the conversion or only the conversion behind it. The replay that takes the flushed tag is turned into another conversion, a conversion the other way, a multiply or an add, whose result must not show the flushed work.
   * - ``top_bin_dynamic``
     - Status writes of a new rounding direction and new trap enables, some with an undefined direction, between groups of one to three conversions with dynamic rounding, on inexact operands and exact ties.
   * - ``top_bin_sources``
     - Infinities and NaNs of both encodings with bits set after the marker and payloads of 0, 1, 10^15-1, 10^15 and 2^50-1, and binary64 NaN payloads from 0 to 2^51-1, each alone with traps disabled and with every trap enabled, which must report 23 and 21 cycles after dispatch. Each of the 24 non-canonical declets in each declet position, and large-form BID coefficients from 2^53 to 2^54-1. Decimal128 and undefined formats in every direction must be illegal and report after 10 cycles.
   * - ``top_bin_slots``
     - A divide followed by 15 conversions, FMAs, adds, multiplies and exp operations that start 0 to 29 cycles after it. Beyond its wait when alone, the divide result must wait at most 21 cycles (decimal64) or 20 (decimal128) for a round slot and an add at most 4 cycles in the holding line, and a conversion must report as many cycles after leaving vdf_bin as when alone.
   * - ``top_bin_traffic``
     - Both conversions among loads, stores, FMAs, adds, elementary operations and divides on recently written registers, with a status write every 40 operations, illegal formats, non-canonical sources, flushes with load data in the flush cycle, and a reset every 1000 operations.

``ctrl_bin_booking``, ``ctrl_bin_late`` and ``ctrl_bin_mix`` run the conversion bookings on vdf_issue with modelled pipes. ``ctrl_bin_booking`` issues conversions alone, with decimal128 formats that must be illegal, and before and after multiplies, elementary operations and other conversions, and checks each issue cycle and the spacing of conversion streams against the booking rules. ``ctrl_bin_late`` places late divide and elementary results of both formats from 4 cycles before to 6 cycles after the issue of a conversion. ``ctrl_bin_mix`` runs conversions in a random mix of adds, multiplies, divides, elementary operations and flushes.

Every test also checks that each conversion leaves vdf_bin 15 cycles after it enters. ``make bin-search`` runs the search of the microarchitecture manual (*Binary64 conversion numerics*) that writes the worst cases, and is not in CI.

``top_elem_midpoint`` runs the two decimal128 exp arguments next to a midpoint of ``dv/tests/cases/elem_midpoint.txt``. It fails when a result is not faithful, and prints each faithful result that is not correctly rounded.

Datapath check
--------------

A fault-free run never shows trap cause 8. The reference model never expects it, so the scoreboard of every top-level test, and of the accuracy runs that use the top-level testbench, fails a report with cause 8 that no injected fault explains, with the message "datapath check without an injected fault".

``top_residue_subtract`` runs 15,376 effective subtractions of add, subtract and FMA, the case in which the adder leaves out the +1 of the ten's complement because its sticky bit is set. It covers every alignment distance from 0 to p+3 digits and the distances 40, 100, 400 and the largest of the format, both result signs, subtrahends dropped in part, in whole and at the edge of the window, all-nines coefficients and multiples of 9, in every rounding direction and the dynamic mode, in both formats and encodings, with the exact cases beside them. It includes decimal64 1234567890123456 - 0.001 and a decimal128 case of the same shape. The test fails when a result differs from the model or a report has cause 8, and when a class, format or direction lacks an exact or an inexact case.

``unit_residue`` checks ``vdf_residue`` at every length from 1 to 70 digits in BCD and BCD-4221, which covers every length that the RTL instantiates, against residues from its Python generator, and the modulo-9 functions of ``vdf_residue_pkg`` on every input.

Fault campaign
~~~~~~~~~~~~~~

The fault tests flip single bits of the checked registers from the testbench, by hierarchical write, with no hook in the RTL. ``dv/top/vdf_fault_table.svh`` lists each register with its width, its group (digit, residue, alignment, selection or control) and the valid and tag of the stage that holds it. A flip is made at the falling edge of a cycle in which the register holds the chosen operation, so that the next rising edge takes the flipped value and the register then updates as usual. ``top_fault_directed`` checks this on a trace of the register.

Each flipped operation is classified at its commit against the reference model.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Condition
   * - masked
     - no cause 8, and the committed result, report and flags equal the model's
   * - detected
     - cause 8 in the report and at commit, with no register write and no flag change; the core model then flushes with the trap's tag and executes the operation and everything younger again, and the new execution must match the model
   * - silent
     - no cause 8, and a committed result or flag that differs from the model; the committed state is taken over so that later checks go on

Only operations that the check covers are flipped: finite or zero operands and a finite or zero result in the model, finite binary64 sides of a conversion, and no trapping, illegal or status operation (*Interface*, *Datapath check*). Other operations stay in the stimulus unflipped and are counted as skipped. One flip is in flight at a time, and an operation executed again is not flipped, so that no flip is lost to the flush of a detected one. Registers held seldom are chosen first. Operands include multiples of 9, all-nines coefficients in both formats, inexact effective subtractions and cancelling FMAs.

.. list-table::
   :header-rows: 1

   * - Test
     - Registers and operations
   * - ``top_fault_add``
     - vdf_add, the holding line and the first-stage check registers of vdf_round, over every class of the add pipe, with adds that wait in the holding line behind FMAs
   * - ``top_fault_mul``
     - vdf_mul, its array and sum, over multiply and FMA in both formats
   * - ``top_fault_pass``
     - the borrowed-pass delay and verdict registers of vdf_mul and the error bits of vdf_elem and vdf_bin, over exp, ln, log10, 10^x and both binary64 conversions
   * - ``top_fault_directed``
     - the flip engine, cause 8 ahead of an enabled invalid, overflow and inexact trap, the four review cases of *Design review* (findings 16 to 19), a faulty result bypassed to a younger operation and read by a store, a flush of the faulty operation before its commit, cause 8 in either commit lane, and a reset during the campaign with work in the first cycle after it

A campaign ends once every bit of every register of its table has been flipped and every group has 40 classified flips, and it fails when a bit was never flipped by its cycle limit. A silent flip of a digit register fails the test with a line that gives the operation, operands, register, bit, expected and seen values. Silent flips of the other groups are printed in the same way and counted, and do not fail the test, because the check does not cover them in full (a flipped operand select of a compare, for example, picks the other operand with a correct residue). The log gives the counts of each group.

RTL assertions are off in the fault tests, because a flip breaks data invariants that the assertions state for fault-free operation. Verilator ignores the scope argument of ``$assertoff``, so they are off in the whole design. The scoreboard and the invariant monitors stay on.

The check of data exceptions that arrive with cause 8 is made in ``unit_round``, because no checked operation raises a data exception at the top level. ``unit_round``, ``unit_elem`` and ``unit_bin`` also drive records and pass verdicts that fail the check, including the last pass of an operation.

Stress test
-----------

``top_stress`` runs one random stream of all operation classes on both lanes. Its operands are random bit patterns, and it builds dependent chains across classes and formats. Flushes are timed to land inside divides and elementary operations, and the stream also sets trap enables, applies store backpressure and resets in mid-traffic. The test fails unless each class commits and flushes remove operations inside both units.

Producer lookup tests
---------------------

The source lookup among the loads of the LSQ has seven directed tests.

``ctrl_lsq_realloc`` commits a load, which frees its entry, and gives the entry to a younger load of the same register. Meanwhile an older reader of that register waits in the IQ, held behind an add that waits for a load or behind a full CB. The test varies three timings:

* the cycles from the free to the new load's dispatch (1 to 5),
* the reader's wait after that dispatch (1 to 25 cycles),
* the new load's data (before, in and after the reader's issue cycle).

It covers each entry, both commit lanes, two entries freed in one cycle and a free held back by a store that waits for the load-store unit.

``ctrl_lsq_pair`` dispatches a load and its reader in one cycle in both lane orders, with the load data before, in and after the cycle in which the reader can issue. ``ctrl_lsq_wrap`` places loads and their readers on both sides of tag 0. ``ctrl_lsq_flush`` removes a load together with its waiting reader, or a younger load beside a waiting older reader, and gives the freed entries to new loads and readers. ``ctrl_lsq_reset`` resets the unit with the IQ full of readers waiting on loads and dispatches a load and a reader in the first cycle after it. ``top_lsq_lookup`` creates the same situations on the whole block in all four formats, with 64- and 128-bit loads, and checks the readers' results against the reference model.

``ctrl_lsq_held`` holds a store at the load-store unit and commits a younger load of a register in lane 0, so the load keeps its entry after its commit. Beside the load, lane 1 commits a writer of the register, a load of it, a writer of another register or nothing. Readers of the register are dispatched in the commit cycle, in the next cycle and later, with or without a younger CB writer or LSQ load of the register, and half of the cases hold them in the IQ behind an add that waits for a load. The store leaves 0 to 10 cycles after the commit, and new loads of the register take the freed entries of the store and the load while the readers wait. The load is placed in each of the 16 entries, and the lane 1 writer in each CB entry.

The tests find the LSQ entry of a load by counting allocations from reset. This works because the LSQ allocates at its tail in program order and a flush gives back the youngest entries. Each test counts the situations it creates and fails when one of them is missing.

At the top level the load goes first in the pair after reset. The register file is undefined after reset, and the scoreboard cannot check a reader of it. ``ctrl_lsq_reset`` runs both orders and checks that a reader older than the load beside it issues in the cycle after its dispatch.

The lookup over the completion buffer has two directed tests, ``ctrl_cb_lookup`` with modelled pipes and ``top_cb_lookup`` on the whole block in all four formats. They place two, three and four writers of one register in the CB with a reader behind each, starting at each entry, and put a slow divide at each position among the writers. The youngest writer is then done while an older one runs and the reverse, and with commits held or free, older writers commit while the youngest runs and its reader waits. A flush removes the younger writers with their readers. A new reader follows in the next cycle and must take the oldest writer left or the register file, and new writers take the freed entries. Further cases put a load of the register behind the CB writers and ahead of them, read one register in two and three source slots or two registers from different writers, and dispatch a load and a reader of the register in one cycle in both lane orders.

The tests find the CB entry of each operation by counting allocations from reset, and the control test checks that count against the entry the unit allocates. For each reader they record the writers and loads in flight in its issue cycle. Among other counts, they count the readers for which an older writer still in the CB sits at a higher entry than the youngest, or is the oldest, and holds a value that the reader must not see. A lookup that takes the highest entry, which is wrong only across the wrap, or the oldest writer would give these readers a wrong operand. Each test fails when a count is zero. The planted bugs P03 and P04 are these two lookups.

``top_regpress`` runs a random stream on both lanes whose operations, loads and stores use only two to four registers at a time, so that most sources have several producers in flight in the CB and the LSQ when they issue. Commits are held back so that the CB and the LSQ fill, load data comes out of order and up to 90 cycles late, stores wait for the load-store unit, and flushes land at random tags. One reset in mid-traffic is followed by a load and a reader of its register in the first cycle after it. Every result is checked against the reference model. The test counts sources with two or more CB writers at issue, sources with a CB writer and an older load, CB allocations that wrap, sources whose youngest CB writer or load sits in a lower entry than an older one, and flushes that remove a producer while its reader waits, and fails when any of them is zero. It finds CB entries by counting allocations from reset and takes each operation's issue cycle from its entry into its pipe at the observation points.

Accuracy
--------

``make accuracy`` draws 200,000 decimal64 and 50,000 decimal128 arguments from a fixed seed, evenly over the four functions and both encodings. It issues them with roundTiesToEven through the top-level testbench, built without line coverage. Expected values come from Python's decimal module at p+25 digits or more. For each function and format the arguments are drawn from the regions below.

.. list-table::
   :header-rows: 1

   * - Region
     - Share
     - exp and 10^x
     - ln and log10
   * - Whole domain
     - 34.5%
     - magnitude 10^-(p+3) up to the decade of the zero threshold, either sign
     - every exponent of the format, subnormals included
   * - Near 1
     - 20%
     - 1 moved by less than 10^-k, k from 1 to p
     - 1 moved by less than 10^-k, k from 1 to p
   * - Near 0
     - 15%
     - magnitude 10^-1 down to 10^-(p+6)
     - subnormals and the lowest 24 decades
   * - Large
     - 15%
     - magnitude 10 up to 1.02 times the zero threshold
     - the highest 24 decades
   * - Thresholds
     - 15%
     - beside overflow, the subnormal threshold, the smallest subnormal and the zero threshold
     - beside the largest number, 10^emin and powers of ten
   * - Special
     - 0.5%
     - zeros, infinities, NaNs, integers for 10^x
     - zeros, infinities, NaNs, negative numbers, powers of ten

The run fails when a result is not faithful, or when an exact or special result differs from the rule of the interface manual. It also fails when fewer than 99.9% of either format's rounded results are correctly rounded. Each miss is printed with its argument, the expected value and the result.

The same run draws 200,000 binary64 sources and 200,000 decimal64 sources for the two binary64 conversions, over every exponent, both encodings and the five directions. Their expected values come from Python alone (``create_decimal_from_float``, and exact fractions rounded to binary64), not from the reference model, and the run fails on any result that is not correctly rounded.

Runs of ``unit_elem`` on fresh vector seeds found two results next to a midpoint that ``make accuracy`` does not reach. They are listed among the known issues of the block and run in ``top_elem_midpoint``.

Coverage
--------

Coverage is Verilator's line coverage with user cover points, counted from the first release of reset. ``make coverage`` builds each testbench once with coverage. It takes the runs of ``make test`` whose testbench and command are unchanged, runs the others, and checks line, branch and cover-point coverage of the RTL.

``make test`` runs the same instrumented testbenches. They are compiled at -O1, or at -O0 for the control, multiplier and rounding testbenches, whose tests take a few seconds.

Verilator 5.052 counts a package function only where a module calls it, and places no points in continuous assignments without ``?:``. It never counts an arm that ends in ``return``, and it increments the counters of some combinational blocks only in their time-0 evaluation. Those blocks, the generated tables and the constant functions are excluded. ``dv/coverage/exclusions.txt`` gives each exclusion and its reason. Three arms of vdf_elem are excluded as unreached in operation, each with its argument. A block that reads only constants, such as the array cycles of a binary64 conversion in vdf_reserve, runs only in the time-0 evaluation and is excluded as well. The rejecting arm of ``bcd_valid`` in vdf_pkg is excluded because only the BCD digit assertions call it.

The cover points of the top level are listed below.

* A flush against each pipe.
* Full queues.
* Commits on both lanes.
* Divide and elementary requests together.
* Inexact results per direction and format.
* A trap of each cause.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs on vdf_retire with a 4-entry buffer and on vdf_issue with its 8-entry queue, side by side. The properties are proved by k-induction. The bound proofs rest on windows of the environment:

* vdf_retire receives results within 6 cycles of allocation, and a ready head commits within 3.
* vdf_issue sees its sources ready within 2 cycles.
* The divider and the elementary unit make their last request within 66 cycles of issue.
* An elementary result is announced 20 cycles before its request, and an elementary operation borrows at most 3 passes.

The issue-order proof compares tags only, with the operand and destination fields tied to constants. The cover tasks are not in CI, because they take about 15 minutes for vdf_retire.

``make formal-sim`` binds the proved properties as concurrent assertions into Verilator runs of the two units under random legal stimulus.

Netlist simulation
------------------

``make gate`` runs the whole block on the netlists of ``make synth`` in Icarus, with the Verilog cell models of the flow. The test starts from X, applies one reset cycle and then runs a short operation test. The test contains same-cycle dispatch on both lanes, a flush, traps, store backpressure, inexact elementary results and both binary64 conversions, with a signaling NaN and a dynamic-rounding underflow. The reports, stores, traps and final status register are compared with the reference model. The test also checks that each paired dispatch, flush, trap and held store of its vectors took place.

``GATE_FLAGS="--only rtl"`` runs the same test on the RTL as the Yosys front end reads it. ``GATE_FLAGS="--only top"`` runs ``top_smoke`` on the netlists in Verilator. ``make gate`` is not in CI, because it needs the netlists of ``make synth`` and the cell models of the flow.

The step registers of vdf_elem_prod and the operation word of vdf_elem are reset for the netlist simulation. Synthesis folds the hold of the registers that they feed into their update logic, and flops that no step has loaded would leave the result unknown in a simulation started from X.

Mutants
-------

``make mutants`` applies each mutant of ``dv/mutants/mutants.tsv`` to a copy of the RTL and runs the test that is meant to catch it. A mutant that no test can catch must be proved equivalent with eqy or waived with a written argument. Each draw takes half of its lines from control files and half from datapath files. The draws over the older-load lookup and the register-only producer picks are the exceptions, because those changes added control lines only.

``dv/mutants/planted.tsv`` lists test bugs chosen by hand. Each is a one-line edit with the test that must fail on it, for example a status register that records the trap cause and tag one cycle late (``top_trap_timing``). P05 loads the shared BCD to binary encoder for a binary64 result one stage late, so the result reads the value of the previous load (``top_bin_encoder``). ``make mutants`` applies each to a copy and runs its test.

A failed check or the testbench's watchdog counts as a catch. A build error, a wall-clock time-out or a test missing from ``dv/tests.txt`` fails the run.

The mutant builds rely on ccache, which serves the unchanged generated files. A mutant that renames a temporary of the generated root header (M39) misses the cache and rebuilds its testbench whole. A copy keeps only its log once its verdict is in, so the run needs disk for one testbench build per job rather than one per mutant, which would take about 19 GB.

Rows of the table
~~~~~~~~~~~~~~~~~

Five drawn rows are not in the table because they do not build. M02 mutates an elaboration check that then stops the build. M27, M34, M38 and M58 move a generate-loop bound out of range, which slang rejects. Two further draws on such lines were dropped before the table was committed, so ids M60 and M61 are unused.

M48, M49, M50, M53 and M68 left the table because their lines are gone.

When the helpers moved into the packages and vdf_add and vdf_elem were split, 47 rows moved with their statements and none left the table. M16, M22, M29 and M30 mutate vdf_add_special, M65 mutates vdf_elem_reduce and M73 mutates vdf_elem_types_pkg. Where the move rewrote a statement, the row applies the same fault to the new text (M16, M17, M22, M28, M29, M39, M65 and M73). M65 targets the compare of the state register with the decode state. That compare sits on a port connection of vdf_elem_reduce, where the row negates the load condition ``i_decode``.

M69 to M74 were drawn from the lines that the second area cut of vdf_elem added. M75 to M80 were drawn from the lines that the older-load lookup added to vdf_issue and vdf_lsq, all from control files. M81 to M86 were drawn from the lines that the register-only producer picks added to vdf_lsq and vdf_retire, also from control files. M83 runs a loop of vdf_lsq one step past the vector, which writes nothing, and eqy proves it equivalent. M87 to M98 were drawn from the lines that the binary64 conversions added. The draw splits by file, with vdf_reserve, vdf_issue and vdf_mul as control files and vdf_bin, vdf_round, vdf_round_bin and the three vdf_unpack files as datapath files. The valid lines of vdf_bin are therefore in the datapath pool (M98).

Waivers and notable rows
~~~~~~~~~~~~~~~~~~~~~~~~

M71 clears a flag of vdf_elem in cycles where the flag is not read. eqy cannot prove it equivalent, so it is waived with that argument.

M73 sets the first carry of the leading-digit sum of W. An assertion of vdf_elem_log catches it by checking the five-digit estimate against its digits and carry bits, and before that assertion the row survived ``unit_elem``. The sum is a function of vdf_elem_types_pkg that vdf_elem_iter also calls for the first-factor index, so the row reaches both modules.

M90 drops the product-exit bookings of a binary64 conversion. The result is the same in every state reached from reset: a conversion pass and every other product that can meet it at the exit take 8 cycles, so their entry bookings already meet, and a decimal128 multiply, whose product takes 10 cycles, shares at least one of its two array cycles with the conversion whenever their exits meet. Before the assertion ``a_bin_exits`` of vdf_reserve the row survived ``ctrl_bin_booking``, and eqy cannot prove it because the exit tables of the two designs differ and the proof starts from any state of them. The assertion checks that a conversion books each product exit one multiply latency after its pass entry, and ``ctrl_bin_booking`` now fails on the row.

M99 to M114 were drawn from the lines that residue checking added, with vdf_round, vdf_round_pkg, vdf_round_bin, vdf_elem, vdf_bin and vdf_mul as control files and vdf_add, vdf_align, vdf_residue, vdf_residue_pkg and the other multiplier files as datapath files. The vdf_bin rows fall on the load enables of its datapath registers. M102 and M108 run a parity loop one digit past its vector, which writes nothing, and eqy proves them equivalent. Mutants that weaken a check are caught by the fault tests (M109 by ``top_fault_add``, M112 and M113 by the review cases of ``top_fault_directed``), and mutants that break a prediction by the false-alarm check of ordinary tests. M110 reports a digit cut at the first-pass merge only when both carry-save vectors hold one. A flip in one tree vector above the merge is then dropped whole and the product stays right, so the campaign sees no silent result. ``top_fault_directed`` flips such a digit in the high pass of a small decimal128 product and expects cause 8. P06 drops the carry that an effective subtraction leaves out under sticky from the prediction of vdf_add, and ``top_residue_subtract`` fails on it. P07 sends multiply records without a check, and ``top_fault_mul`` fails on it.

The trap cause of vdf_round moved into a function of vdf_round_pkg that the binary64 stage also calls, so M20 and M23 apply the same faults to the function's lines and reach both result kinds.

Continuous integration
----------------------

``.ci/run`` calls ``make lint elab test coverage formal formal-sim mutants accuracy`` and prints the time of each target. The times below were taken on commit 3d3409a in a fresh clone with an empty HOME, with the run pinned to 2 cores of an 8-core machine whose other cores were lightly loaded. The earlier runs on 4 and 8 cores were made before the binary64 conversions and are not repeated here.

.. list-table::
   :header-rows: 1

   * - Target
     - 2 cores (s)
   * - lint
     - 14
   * - elab
     - 15
   * - test
     - 480
   * - coverage
     - 4
   * - formal
     - 53
   * - formal-sim
     - 17
   * - mutants
     - 886
   * - accuracy
     - 588
   * - total, with the tool check
     - 2,057
