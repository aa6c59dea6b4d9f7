# Vilaine-DFPU

Vilaine-DFPU is an IEEE 754-2008 decimal floating-point unit for decimal64 and decimal128 in the DPD and BID encodings, built to sit beside every core of a server processor. The core dispatches decoded operations on an operation lane and loads and stores on a memory lane. The unit keeps its own 32-entry 128-bit register file, reports each completion, and changes registers and flags only when the core commits the operation's tag. The target clock is 384 MHz on ASAP7.

```
 op lane ---> vdf_issue ---> vdf_unpack --+--> vdf_add --> vdf_hold --+
              IQ 8           3 lanes      +--> vdf_mul <----------+   |
              scoreboard     DPD, BID     |    8/10 cycles        |   |
              reservations   decode       +--> vdf_div ---------- | --+--> vdf_round ---> vdf_retire ---> completion
              late results                |    digit recurrence   |   |    2/3 cycles     CB 16, RF 32x128,   report
                 ^                        +--> vdf_elem ----------+   |    DPD, BID       status register
                 |                        |    borrowed passes        |    encode         commit x2, flush, trap
                 |                        +--> vdf_cvt ---------------+                        |
 mem lane ---> vdf_lsq 16 <-- load data                     store data (at commit) <-----------+--> load-store unit
                 |---> load completion
```

The interface is specified in the interface manual (*Interface*), the units in the microarchitecture manual (*Microarchitecture*), whose section *Elementary function numerics* gives the numerical analysis of exp, ln, log10 and 10^x, and the review of the architecture in *Design review*. The three manuals are in `doc`. Software sees the status register through `include/vdf_regs.h`.

## Features

Every unit of the architecture is in RTL, wired into `vdf_top` and tested at the top level.

- Both lanes, the 8-entry issue queue with its scoreboard over the completion buffer and the older loads, operand bypass from the round output and the load-data port, and the reservation table for round slots, the holding line, the add arrival, the multiplier array, the late results of the divider and the elementary unit, and the borrowed passes and announced result of an elementary operation, which are booked ahead so that neither waits.
- Decode of every bit pattern of the four encodings, including non-canonical declets, out-of-range BID coefficients and NaN payloads.
- Add, subtract, quiet and signaling compare, minimum, maximum, quantize, rescale, round to integral (both), copy, negate and abs.
- Multiply and fused multiply-add on a 34-by-17-digit BCD array with three registered BCD-4221 carry-save sub-trees, one decimal64 operation per cycle, decimal128 in two passes, and exact product-plus-addend alignment before rounding.
- Divide, square root and remainder on a radix-10 recurrence with quotient digits -9 to 9 and a signed-digit residual, each digit applied as a sum of two multiples from {0, 5d, 10d} and {0, d, 2d}, so that no multiple needs an adder.
- exp, ln, log10 and 10^x on the decimal antilogarithm recurrence and its multiplicative normalization, with W and E in carry-save form, a 35-entry first-factor table and a repeated first step, digit selection by rounding against table rows addressed by the step index, tables that stop where the series terms take over, the exp range-reduction estimate inside the unit, the remaining range reduction on borrowed multiplier passes, and a separate path for arguments near 1.
- Conversions between decimal64 and decimal128, between DPD and BID, to and from signed and unsigned 64-bit integers, and to and from packed decimal with digit and sign validation.
- Rounding in the five directions with preferred exponents, clamping, overflow, underflow and subnormal results, and canonical DPD and BID encoding of every result.
- Status read and write with dynamic rounding and trap enables, traps reported at completion and taken at commit, and data exceptions and illegal operations that always trap and write nothing.
- The 16-entry completion buffer, two commit lanes, the 16-entry load and store queue with stores released at commit, and flush at any tag, including a divide or elementary operation in flight and its borrowed passes.

## Building and testing

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/vdf_top.f`, then runs `rtl/gen_vdf_elem_pkg.py` into the build folder and fails unless its output matches the committed vdf_elem tables file for file and byte for byte |
| `make elab` | Yosys reads the design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | builds the seven testbenches side by side and runs every test in `dv/tests.txt` |
| `make accuracy` | runs the elementary-function accuracy target through the top-level testbench |
| `make coverage` | takes the runs of `make test` where the testbench and command are unchanged, and runs the others, on testbenches built once with Verilator line and user coverage, and checks line, branch and cover-point coverage of the RTL, counted from the first release of reset |
| `make formal` | SymbiYosys proofs on vdf_retire with a 4-entry buffer and on vdf_issue with its 8-entry queue, side by side |
| `make formal-sim` | runs the proved properties as concurrent assertions in Verilator under random legal stimulus |
| `make mutants` | applies each mutant of `dv/mutants/mutants.tsv` (deliberate test bugs) to a copy and runs the test that catches it, or proves it equivalent with eqy, and does the same for each bug of `dv/mutants/planted.tsv`, whose named test must fail |
| `make gate` | runs the whole block on the netlists of `make synth` in Icarus, from X through one reset cycle and then a short operation test with same-cycle dispatch on both lanes, a flush, traps, store backpressure and inexact elementary results. The reports, stores, traps and final status register are compared with the reference model, and the test checks that every paired dispatch, flush, trap and held store of its vectors took place. `GATE_FLAGS="--only rtl"` runs the same test on the RTL as the Yosys front end reads it, and `GATE_FLAGS="--only top"` runs `top_smoke` on the netlists in Verilator (not in CI, because it needs the netlists of `make synth` and the cell models of the flow) |
| `make model-check` | checks the C reference model against Python's decimal module in 37 s (not in CI, because it checks the model rather than the RTL, and the model changes seldom) |
| `make elem-model` | runs the bit-accurate model of the vdf_elem datapath on 200,000 decimal64 and 50,000 decimal128 arguments of each function against Python's decimal module, and fails when an error bound, a faithful result or the roundTiesToEven target is missed (not in CI, because it takes 14 minutes on 2 cores) |
| `make synth` | synthesizes every unit alone and `vdf_top` with its units as black boxes with the OpenROAD flow for ASAP7, in parallel, then times each unit and the joined netlists of the whole block at the slow (WC) and fast (BC) corners (not in CI, because it needs the OpenROAD flow and takes 35 minutes on 8 cores) |
| `make pnr` | lays out each partition of `PNR_PARTITIONS` with the flow through detailed routing and its final report, with the config and SDC of `make synth`, times the routed netlist with its extracted parasitics at both corners, and prints the table of `syn/pnr_summary.py` (not in CI, because one partition takes 20 minutes to 4 hours) |
| `make netlist-check-<partition> GOLD_SYNTH=<folder>` | compares the netlist of `make synth-<partition>` with the one in the synthesis folder of the commit that was laid out, as text without comments, attributes and blank lines, and when they differ proves them equivalent with Yosys and ABC, with the flops matched by register name. `NETLIST_MAP`, by default `syn/netlist_map/<partition>.map`, renames the numbered registers and glue ports of the new netlist to those laid out, and `syn/glue_register_map.py` pairs the registers of two glues by the wires they drive (not in CI, because it needs the netlists of the flow) |

CI runs `.ci/run`, which calls `make lint elab test coverage formal formal-sim mutants accuracy` and prints the time of each target. The tools are Verilator 5.052, slang 11, Verible, Yosys 0.69 with `read_slang`, Python 3.11, gcc and ccache, which serves the unchanged generated files of the mutant builds. slang, Verible, eqy, sby and the solvers of the proofs and equivalence checks, bitwuzla and yices-smt2 (Yices 2), have no Debian package, so `.ci/run` stops when one is missing. `make synth`, `make pnr` and `make gate` need `FLOW_HOME` to name the `flow` folder of the OpenROAD flow scripts. They use its Makefile and ASAP7 platform, with the Liberty files for timing and the Verilog cell models for the netlist simulation, and need OpenROAD 26Q2, OpenSTA 3.1.0 and Icarus Verilog 13.0 on the path. `vdf_elem_pkg` and the constant table modules `vdf_elem_*_rom` are generated by `rtl/gen_vdf_elem_pkg.py` and committed with it. The generator formats them with `verible-verilog-format` and stops when it is missing.

## Verification

The reference model in `dv/model` is C code with its own arbitrary-precision decimal arithmetic, written from the interface manual and called over DPI. `dv/top` holds the top-level testbench, with a core model that dispatches on both lanes, returns load data out of order, applies store backpressure, commits, traps, flushes and resets in mid-traffic, and a scoreboard that checks every report, register write, store and status-register value against the model. For exp, ln, log10 and 10^x it accepts exactly the three results the interface manual allows (the operation's direction, toward negative and toward positive infinity, each with its own flags). The status register is compared with the model in every cycle, so the cause and tag of a trap must be in it in the cycle after the trapping commit, which is also the cycle in which `o_trap_valid` must carry that tag and cause. Bound assertions check that every accepted tag completes once or is flushed, that registers and flags change only at commit, that the status register holds the cause and tag on `o_trap_tag` and `o_trap_cause` whenever `o_trap_valid` is high, and that every result written is canonical. `dv/ctrl` tests vdf_issue, vdf_retire and vdf_lsq with modelled pipes, including the design-review cases. vdf_unpack, vdf_round, vdf_mul, vdf_div and vdf_elem have unit testbenches in `dv/unit`, whose expected values come from Python's decimal module and Python integers. `dv/unit/elem/elem_model.py` is a bit-accurate model of the elementary datapath, used to check its error bounds (`make elem-model`) and never as a source of expected values.

The requirements' corner cases each have a named test: `top_fma_cancel` (an FMA whose product cancels the addend, every direction, both formats and encodings), `top_fma_noncanon` (non-canonical encodings in a, b, c and all three), `top_elem_thresholds` (exp and 10^x either side of the overflow, subnormal and underflow-to-zero thresholds, every direction), `top_corners` (quantize to an out-of-range exponent) and `top_div_flush_finish` (a flush on the cycle the divider finishes and the cycles around it, with the flush tag just older and just younger). `top_reset1` holds reset for exactly one cycle with every pipe busy, loads waiting for data and stores held by backpressure, checks that offers during reset are refused, and transfers on both lanes, or on either alone, in the first cycle after it. `top_edges` sends load data in the cycle of the flush that removes its load and in the load's own dispatch cycle, checks that the unit drops both and that the tag and the load complete later, and checks that an illegal operation of every format reports at the decimal64 latency of the add pipe. `top_trap_timing` takes traps of every cause in commit lane 0 with no commit in lane 1 nearby, with one in the cycle before and with one within three cycles after, and in lane 1 beside an older commit, together with traps right after the flush of another and status reads right after a trap, and fails when any cause misses any of these. `top_elem_contention` issues every elementary function in both formats and encodings into a decimal64 FMA stream, a decimal128 multiply stream and the random add and FMA mix, and `top_elem_worst` places multiplies and adds where the booking rules make each borrowed pass and the result request wait longest, swept over every alignment. Both fail when an elementary operation takes more than 48 or 100 cycles in vdf_elem, and so do assertions in vdf_elem and vdf_top in every test that runs it. A monitor bound to vdf_top (`dv/top/vdf_elem_bound.sv`) holds every elementary operation of every top-level test to the cycles in vdf_elem that the interface manual allows under any traffic for its function and format, counted from its `i_valid` to its `o_valid`, and fails the test when one takes longer. `top_elem_forward` dispatches an add, a multiply, an FMA with the result in each operand position, a divide, a compare, exp and 10^x in the cycle after exp, ln, log10 or 10^x, in both formats and encodings, with the result stored on the memory lane. The core model issues these readers without waiting, derives their expected values again from the value written at commit, and checks the reports that came earlier at that point. Half of the producers are held from commit until their readers have reported, which must happen, and flushes remove a producer while its readers wait or remove readers whose checks wait. `top_elem_random` places such readers behind two in five of its elementary operations. `top_stress` runs one random stream of every operation class on both lanes, with random bit patterns as operands, dependent chains across classes and formats, flushes timed to land inside divides and elementary operations, trap enables, store backpressure and resets in mid-traffic, and fails unless every class commits and flushes remove operations inside both units.

Besides the drawn mutants, `dv/mutants/planted.tsv` lists test bugs chosen by hand, each a one-line edit with the test that must fail on it, for example a status register that records the trap cause and tag one cycle late (`top_trap_timing`). `make mutants` applies each to a copy and runs its test, where a failed check or the testbench's watchdog is a catch, and a build error, a wall-clock time-out or a test missing from `dv/tests.txt` fails the run.

The source lookup among the loads of the LSQ has six directed tests. `ctrl_lsq_realloc` commits a load, which frees its entry, and gives the entry to a younger load of the same register while an older reader of that register waits in the IQ, held behind an add that waits for a load or behind a full CB. It varies the cycles from the free to the new load's dispatch (1 to 5), the reader's wait after that dispatch (1 to 25 cycles) and the new load's data (before, in and after the reader's issue cycle), and covers every entry, both commit lanes, two entries freed in one cycle and a free held back by a store that waits for the load-store unit. `ctrl_lsq_pair` dispatches a load and its reader in one cycle in both lane orders, with the load data before, in and after the cycle in which the reader can issue. `ctrl_lsq_wrap` places loads and their readers on both sides of tag 0, `ctrl_lsq_flush` removes a load together with its waiting reader, or a younger load beside a waiting older reader, and gives the freed entries to new loads and readers, and `ctrl_lsq_reset` resets the unit with the IQ full of readers waiting on loads and dispatches a load and a reader in the first cycle after it. `top_lsq_lookup` creates the same situations on the whole block in all four formats, with 64- and 128-bit loads, and checks the readers' results against the reference model. The tests find the LSQ entry of a load by counting allocations from reset, because the LSQ allocates at its tail in program order and a flush gives back the youngest entries. Each test counts the situations it creates and fails when one of them is missing. At the top level the load goes first in the pair after reset, because the register file is undefined after reset and the scoreboard cannot check a reader of it. `ctrl_lsq_reset` runs both orders and checks that a reader older than the load beside it issues in the cycle after its dispatch.

`top_regpress` runs a random stream on both lanes whose operations, loads and stores use only two to four registers at a time, so that most sources have several producers in flight in the CB and the LSQ when they issue. Commits are held back so that the CB and the LSQ fill, load data comes out of order and up to 90 cycles late, stores wait for the load-store unit, flushes land at random tags, and one reset in mid-traffic is followed by a load and a reader of its register in the first cycle after it. Every result is checked against the reference model. The test counts sources with two or more CB writers at issue, sources with a CB writer and an older load, CB allocations that wrap, sources whose youngest CB writer or load sits in a lower entry than an older one, and flushes that remove a producer while its reader waits, and fails when any of them is zero. It finds CB entries the way the LSQ tests find LSQ entries, by counting allocations from reset, and takes each operation's issue cycle from its entry into its pipe at the observation points.

`make accuracy` draws 200,000 decimal64 and 50,000 decimal128 arguments from a fixed seed, evenly over the four functions and both encodings, and issues them with roundTiesToEven. Expected values come from Python's decimal module at p+25 digits or more. For each function and format the arguments are drawn from these regions.

| Region | Share | exp and 10^x | ln and log10 |
|---|---|---|---|
| Whole domain | 34.5% | magnitude 10^-(p+3) up to the decade of the zero threshold, either sign | every exponent of the format, subnormals included |
| Near 1 | 20% | 1 moved by less than 10^-k, k from 1 to p | 1 moved by less than 10^-k, k from 1 to p |
| Near 0 | 15% | magnitude 10^-1 down to 10^-(p+6) | subnormals and the lowest 24 decades |
| Large | 15% | magnitude 10 up to 1.02 times the zero threshold | the highest 24 decades |
| Thresholds | 15% | beside overflow, the subnormal threshold, the smallest subnormal and the zero threshold | beside the largest number, 10^emin and powers of ten |
| Special | 0.5% | zeros, infinities, NaNs, integers for 10^x | zeros, infinities, NaNs, negative numbers, powers of ten |

The run fails when a result is not faithful, when an exact or special result differs from the manual's rule, or when fewer than 99.9% of either format's rounded results are correctly rounded. Every miss is printed with its argument, the expected value and the result.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| add, cycles in vdf_add (decimal64, decimal128) | 4, 5 | 4, 5 | `make test` (top_latency) |
| add, dispatch to report | 10, 12 (interface manual) | 10, 12 (13 with two BID sources) | `make test` (top_latency) |
| multiply and FMA, cycles in vdf_mul | 8, 10 | 8, 10 | `make test` (top_mul_latency) |
| multiply and FMA, dispatch to report | 14, 17 (interface manual) | 14, 17 (18 and 19 with two and three BID sources) | `make test` (top_mul_latency) |
| divide, cycles in vdf_div (worst over hard operands) | at most 24, 44 | 23, 41 | `make test` (top_div_latency) |
| square root, cycles in vdf_div | at most 24, 44 | 21, 39 | `make test` (top_div_latency) |
| remainder with at most p quotient digits, cycles in vdf_div | at most 24, 44 | 23, 41 | `make test` (top_div_latency) |
| remainder at the largest exponent difference | 24, 44 (missed, see the known issues) | 789, 12,327 | `make test` (top_div_latency) |
| exp, cycles in vdf_elem (worst) | at most 48, 100 | 39, 58 | `make test` (top_elem_latency) |
| elementary functions, dispatch to report (worst) | at most 54, 107 (interface manual) | 49, 68 | `make test` (top_elem_latency) |
| 10^x, cycles in vdf_elem | at most 48, 100 | 39, 58 | `make test` (top_elem_latency) |
| ln and log10, cycles in vdf_elem | at most 48, 100 | 43, 61 | `make test` (top_elem_latency) |
| exp, 10^x, ln and log10 among FMA, decimal128 multiply and mixed streams, cycles in vdf_elem (worst) | at most 48, 100 | exp and 10^x 39, 58; ln and log10 43, 61 | `make test` (top_elem_contention) |
| exp, 10^x, ln and log10 with multiplies and adds placed where the booking rules make passes and the result wait longest, every alignment, cycles in vdf_elem (worst) | at most 48, 100 | exp and 10^x 39, 58; exp with \|x\| < 1 28, 46; ln and log10 43, 61 (before the booking change, 55 and 60 in decimal64) | `make test` (top_elem_worst) |
| exp and 10^x, ln and log10, cycles in vdf_elem in every top-level test (worst) | at most 39, 58 and 43, 61 (interface manual) | 39, 58 and 43, 61 over the 23 tests that issue them, `top_stress` among them | `make test` (every top_* test) |
| conversions, cycles in vdf_cvt | 3 | 3 | `make test` (top_cvt_latency) |
| conversions, dispatch to report | 9, 10 (interface manual) | 9, 10, and 10 for every to-integer conversion | `make test` (top_cvt_latency) |
| decimal64 adds with one load per cycle | 1 per cycle | 1.000 | `make test` (top_throughput) |
| decimal64 FMA with one load per cycle, real multiplier | 1 per cycle | 1.000 (data after 13 cycles) | `make test` (top_mul_throughput) |
| F F F F A pattern and random add and FMA mix, real pipes | 1 per cycle | 1.000 and 1.000 | `make test` (top_mul_throughput) |
| decimal64 FMA with one load per cycle, modelled pipes | 1 per cycle | 1.000 (data within 13 cycles), 0.887 (data at 15 cycles) | `make test` (ctrl_tput_fma, ctrl_tput_fma_load15) |
| elementary functions, decimal64 | faithful, 99.9% correctly rounded | 195,580 rounded results, all correctly rounded and none unfaithful; 4,420 exact and special arguments, none wrong | `make accuracy` |
| elementary functions, decimal128 | faithful, 99.9% correctly rounded | 49,337 rounded results, all correctly rounded and none unfaithful; 663 exact and special arguments, none wrong | `make accuracy` |
| reference model against Python's decimal module | no mismatch | 75,469 cases, 0 failed | `make model-check` |
| RTL line and branch coverage over every test, counted from the first release of reset, after 55 listed exclusions (1,151 lines and 947 branch arms, most of them the generated constant tables) | 90%, 90% | 99.9% (2,858 of 2,861), 100% (1,357 of 1,357) on commit df6a6d7 | `make coverage` |
| cover points of the top level (flush against each pipe, full queues, both commit lanes, divide and elementary requests together, inexact results per direction and format, every trap cause) | every point hit | 46 of 46 on commit df6a6d7 | `make coverage` |
| commit order and commit-only changes in vdf_retire, 4-entry buffer | proved | proved by k-induction, depth 10 | `make formal` |
| commit bound in vdf_retire, 4-entry buffer | proved | every entry commits or is flushed within 15 cycles of allocation when results arrive within 6 cycles and a ready head commits within 3 (k-induction, depth 4) | `make formal` |
| issue order and exactly-once issue in vdf_issue, 8 entries | proved | proved by k-induction | `make formal` |
| issue bound in vdf_issue | proved | the head issues within 87 cycles and every accepted operation within 703, when sources are ready within 2 cycles, the divider and elementary unit make their last request within 66 cycles of issue, and an elementary result is announced 14 cycles before its request (k-induction, depth 20 and 1) | `make formal` |
| proved properties as concurrent assertions | pass | 20,000 random cycles each: 8,189 commits in vdf_retire, 8,943 issues in vdf_issue beside 5,918 loads and stores, no assertion failed | `make formal-sim` |
| whole-block netlist from X through one reset cycle, then 25 operations on both lanes with 8 paired dispatches, a flush, 2 traps and 3 stores held under backpressure | every control output known, every result as the reference model | 7,296 output checks and 128 result checks passed, 0 failed, every paired dispatch, flush, trap and held store sent; the same run without reset is caught | `make gate` (netlists of the RTL of commit 5c489ba) |
| mutants (deliberate test bugs), 68 rows in vdf_issue, vdf_unpack, vdf_add, vdf_mul, vdf_div, vdf_elem, vdf_cvt, vdf_round and vdf_lsq (none in vdf_hold, vdf_retire or vdf_top), each draw half from control and half from datapath files except the draw over the older-load lookup, which added control lines only | every mutant caught or proved equivalent, at most two waived | 64 caught by their tests, 2 proved equivalent with eqy (M19, M66), 2 waived (M56, M71), and both planted bugs (P01, P02) caught, in one run of the whole table on commit aa371ed in 1,717 s with 3 jobs, on a machine without ccache | `make mutants` |

### Synthesis

`make synth` runs the flow's Yosys synthesis with `-noabc`, which leaves out the generic ABC pass inside Yosys's `synth` command. The cells are mapped by the flow's own ABC pass with its speed script, the 2,604 ps period and the slow (WC) libraries. The netlists are timed with OpenSTA on the RVT libraries at the slow (WC) and fast (BC) corners, before placement, with an ideal clock and no wire load. Every port has input and output delays of 30% of the period (5% as minimum), so the slack of a unit alone is pessimistic for inputs that come from registers of a neighbouring unit. "In vdf_top" is the slack of the unit's endpoints in the joined netlists of the whole block, which is the figure that counts. `syn/config.mk` raises the flow's memory limit because Yosys infers the constant tables of vdf_elem as read-only memories, which it maps to logic.

| Design | Cells | Area (um^2) | Setup WC alone (ps) | Hold BC alone (ps) | Setup WC in vdf_top (ps) | Hold BC in vdf_top (ps) |
|---|---|---|---|---|---|---|
| vdf_issue | 12,293 | 1,612 | 393 | 37 | 579 | 37 |
| vdf_unpack | 53,250 | 6,908 | 170 | 47 | 859 | 47 |
| vdf_add | 14,722 | 2,027 | 1,060 | 37 | 1,258 | 37 |
| vdf_hold | 4,381 | 695 | 808 | 50 | 1,507 | 50 |
| vdf_mul | 111,187 | 14,476 | 353 | 37 | 911 | 37 |
| vdf_div | 33,812 | 3,793 | 26 | 47 | 26 | 47 |
| vdf_elem | 105,947 | 11,620 | 229 | 47 | 229 | 47 |
| vdf_cvt | 2,682 | 413 | 1,393 | 48 | 1,531 | 48 |
| vdf_round | 20,190 | 2,413 | 245 | 50 | 298 | 50 |
| vdf_retire | 83,675 | 9,663 | 99 | 50 | 418 | 50 |
| vdf_lsq | 31,815 | 3,805 | 285 | 51 | 889 | 51 |
| vdf_top glue | 836 | 115 | | | 1,464 | 173 |
| whole block | 474,790 | 57,540 | | | 26 | 37 |

| Whole block | Setup worst (ps) | Setup total negative (ps) | Hold worst (ps) | Hold total negative (ps) |
|---|---|---|---|---|
| WC | 26 | 0 | 74 | 0 |
| BC | 1,154 | 0 | 37 | 0 |

These figures come from `make synth` on commit 13539ae, which took 63 minutes with two jobs beside three layouts, with every unit synthesized again on commit 5c489ba, whose RTL differs only in vdf_add and vdf_add_special, and the joined netlists timed again. The RTL of this tree is that of commit 5c489ba. The worst setup path of the block is the residual of vdf_div (+26 ps), and the worst of vdf_elem is its exponent scale register (+229 ps). Against the previous whole-block run (commit b21b7ed with vdf_elem of commit 47c2d8a, 471,903 cells, +89 ps), the helpers moved into the packages give vdf_div a different but equivalent netlist with 66 more cells and 63 ps less slack, the older-load lookup takes 764 cells out of vdf_lsq and adds 816 to vdf_issue, and the split of vdf_elem adds 3,325 cells to it, because the hierarchical synthesis keeps vdf_elem_reduce as a module of its own, so no logic is shared across its ports. The split of vdf_add cost 1,048 cells in the same way until vdf_add_special passed only the invalid flag, and vdf_add now has 570 fewer cells than before. The microarchitecture manual gives vdf_elem's cells and area by sub-module and table before its second area cut (commit 6460022, 119,221 cells) and after it (commit eb29ae7, 102,622 cells).

## Layout

`make pnr` lays out one partition per run, unit by unit, from the config and SDC of `make synth`. A partition must stay under 40,000 cells, so a larger unit is laid out as its own sub-modules, cut where the ports of each are registered on one side, and its remaining logic is cut out with Yosys's `submod` as `<unit>_glue` (`make pnr-<unit>_glue`). The default list is vdf_issue, vdf_add, vdf_hold, vdf_cvt, vdf_round, vdf_lsq, vdf_div, vdf_unpack_convert, vdf_unpack_lane, vdf_unpack_glue, vdf_mul_subtree, vdf_mul_sum, vdf_mul_glue, vdf_regfile_slice, vdf_retire_glue, vdf_elem_iter, vdf_elem_prod, vdf_elem_log, vdf_elem_final, vdf_elem_glue and vdf_glue (the logic of vdf_top between its units). Each partition's cells in `make synth-<partition>` are given below.

| Partition | Instances | Cells | Setup WC alone (ps) | Hold BC alone (ps) |
|---|---|---|---|---|
| vdf_unpack_convert | 1 | 25,023 | 224 | 48 |
| vdf_unpack_lane | 3 | 8,695 | | |
| vdf_unpack_glue | 1 | 2,353 | 1,013 | 50 |
| vdf_mul_subtree | 3 | 18,613 | 490 | 122 |
| vdf_mul_sum | 1 | 25,222 | 1,160 | 37 |
| vdf_mul_glue | 1 | 26,032 | 193 | 37 |
| vdf_regfile_slice | 4 | 13,587 | 754 | 64 |
| vdf_retire_glue | 1 | 25,974 | 81 | 50 |
| vdf_elem_iter | 1 | 31,794 | 476 | 59 |
| vdf_elem_prod | 1 | 21,797 | 493 | 49 |
| vdf_elem_log | 1 | 34,199 | 253 | 50 |
| vdf_elem_final | 1 | 5,009 | 144 | 53 |
| vdf_elem_glue | 1 | 9,715 | 530 | 47 |
| vdf_glue | 1 | 822 | 863 | 267 |

vdf_unpack_convert and the five vdf_elem partitions were measured on commit eb29ae7, and the other partitions are whole units, with the cells of the synthesis table. Twenty partitions have been laid out to the end, on the commits of the layout table. The four instances of vdf_regfile_slice and the three of vdf_mul_subtree are one module each, laid out once. The RTL has changed since most of these runs, so `make netlist-check-<partition>` compares the netlist that `make synth-<partition>` gives on this tree with the one laid out. For the layouts before commit e8deb3c the laid-out netlist is that of `make synth-<partition>` on commit e8deb3c, which earlier comparisons showed to be the same after dropping comments and attributes, and for the layouts of this tree's commits it is the layout's own synthesized netlist.

| Partition | Laid out on | Netlist of this tree against the one laid out |
|---|---|---|
| vdf_add | 442e668 | equivalent |
| vdf_round | 442e668 | same |
| vdf_hold | c217bde | same |
| vdf_cvt | c217bde | same |
| vdf_unpack_lane | 360325d | same |
| vdf_glue | 295499f | same |
| vdf_unpack_glue | b21b7ed | same |
| vdf_div | b21b7ed | equivalent |
| vdf_elem_final | eb29ae7 | same |
| vdf_regfile_slice | eb29ae7 | same |
| vdf_elem_glue | 26e032d | equivalent, with the map of its numbered registers and glue ports |
| vdf_elem_log | eb29ae7 | same |
| vdf_mul_subtree | 9be4032 | same |
| vdf_elem_prod | 010bf5f | same |
| vdf_mul_sum | 010bf5f | equivalent, with the map of six unnamed registers |
| vdf_unpack_convert | 5d7d4a8 | same |
| vdf_elem_iter | e8deb3c | same |
| vdf_retire_glue | e8deb3c | same (setup missed at the slow corner, see the known issues) |
| vdf_issue | 043c967 | same |
| vdf_lsq | 043c967 | same (setup missed at the slow corner, see the known issues) |
| vdf_mul_glue | not laid out to the end | equivalent to that of commit e8deb3c, with the map of its numbered registers |

"Same" is the same text after dropping comments, attributes and blank lines. "Equivalent" is a proof with Yosys and ABC over the cell functions of the Liberty files, with every flop matched by its register name, or by the map in `syn/netlist_map` where synthesis numbers the registers of a glue or leaves them unnamed. The maps of vdf_elem_glue and vdf_mul_glue fit the glue files of one run of the glue step, whose numbering of unnamed glue ports changes from run to run. vdf_div and vdf_add give different netlists because the helpers moved into the packages and vdf_add was split, and vdf_add is equivalent only since vdf_add_special passes just the invalid flag, because the hierarchical synthesis keeps vdf_add_special as a module and otherwise keeps 20 flag registers that the laid-out netlist removed as constant.

| Partition | Commit | Cells | Area (um^2) | Utilization | WC setup worst (ps) | WC hold worst (ps) | BC setup worst (ps) | BC hold worst (ps) | Total negative slack | Unrouted nets | Router DRC violations |
|---|---|---|---|---|---|---|---|---|---|---|---|
| vdf_add | 442e668 | 17,265 | 2,229 | 54% | 883 | 31 | 1,405 | 23 | 0 at both corners | 0 | 0 |
| vdf_round | 442e668 | 20,420 | 2,421 | 50% | 89 | 29 | 1,018 | 46 | 0 at both corners | 0 | 0 |
| vdf_hold | c217bde | 5,158 | 755 | 55% | 491 | 21 | 779 | 40 | 0 at both corners | 0 | 0 |
| vdf_cvt | c217bde | 3,268 | 451 | 55% | 1,183 | 27 | 1,505 | 48 | 0 at both corners | 0 | 0 |
| vdf_unpack_lane | 360325d | 8,983 | 1,112 | 51% | 445 | 52 | 776 | 48 | 0 at both corners | 0 | 0 |
| vdf_glue | 295499f | 3,719 | 272 | 3% | 490 | 328 | 744 | 295 | 0 at both corners | 0 | 0 |
| vdf_issue | 043c967 | 14,521 | 1,797 | 56% | 281 | 20 | 696 | 28 | 0 at both corners | 0 | 0 |
| vdf_unpack_glue | b21b7ed | 5,514 | 510 | 6% | 879 | 43 | 960 | 51 | 0 at both corners | 0 | 0 |
| vdf_div | b21b7ed | 35,744 | 3,940 | 52% | 30 | 35 | 831 | 49 | 0 at both corners | 0 | 0 |
| vdf_elem_final | eb29ae7 | 5,514 | 561 | 53% | 57 | 24 | 589 | 51 | 0 at both corners | 0 | 0 |
| vdf_regfile_slice | eb29ae7 | 13,264 | 1,587 | 50% | 260 | 28 | 644 | 65 | 0 at both corners | 0 | 0 |
| vdf_elem_glue | 26e032d | 11,326 | 1,306 | 27% | 360 | 33 | 781 | 42 | 0 at both corners | 0 | 0 |
| vdf_elem_log | eb29ae7 | 35,661 | 3,879 | 52% | 92 | 40 | 1,101 | 51 | 0 at both corners | 0 | 0 |
| vdf_mul_subtree | 9be4032 | 20,549 | 2,342 | 52% | 95 | 25 | 982 | 62 | 0 at both corners | 0 | 0 |
| vdf_elem_prod | 010bf5f | 21,942 | 2,429 | 50% | 311 | 38 | 1,117 | 52 | 0 at both corners | 0 | 0 |
| vdf_mul_sum | 010bf5f | 26,161 | 3,406 | 52% | 926 | 46 | 1,378 | 24 | 0 at both corners | 0 | 0 |
| vdf_unpack_convert | 5d7d4a8 | 26,412 | 3,398 | 52% | 154 | 44 | 1,038 | 45 | 0 at both corners | 0 | 0 |
| vdf_elem_iter | e8deb3c | 30,683 | 3,256 | 49% | 194 | 51 | 1,033 | 61 | 0 at both corners | 0 | 0 |
| vdf_retire_glue | e8deb3c | 27,520 | 3,374 | 53% | -1 | 30 | 533 | 51 | -2 at WC, 0 at BC | 0 | 0 |
| vdf_lsq | 043c967 | 32,306 | 3,907 | 52% | -1 | 35 | 516 | 52 | -1 at WC, 0 at BC | 0 | 0 |

The cells include the tap cells and the buffers of timing repair. vdf_add and vdf_round took about three hours each on a machine with a load average near 30, vdf_hold and vdf_cvt about 20 minutes each, vdf_unpack_lane about 100 minutes and vdf_glue about 40 minutes, both under a load average of 30 to 45, and vdf_issue about 3 hours, vdf_div about 3 hours 50 minutes and vdf_unpack_glue 26 minutes, two at a time beside synthesis and test jobs (load average 10 to 25). vdf_elem_final took 25 minutes, vdf_regfile_slice 112 minutes, vdf_elem_glue 93 minutes, vdf_elem_log 2 hours 54 minutes and vdf_mul_subtree 64 minutes, three at a time beside test and CI jobs (load average 9 to 19). vdf_elem_prod took about 3 hours and vdf_mul_sum about 2 hours 40 minutes, each in two runs, the second resuming from the last finished step, three at a time beside test and CI jobs (load average 14 to 18). vdf_unpack_convert took 78 minutes, three or four at a time beside a CI job (load average 9 to 22). vdf_elem_iter took 2 hours 6 minutes and vdf_retire_glue 2 hours 19 minutes, three to five at a time beside synthesis, test and CI jobs (load average 12 to 23), with their detailed routes paused for up to 45 minutes while memory was short. vdf_issue took 2 hours 39 minutes and vdf_lsq about 3 hours, each with its detailed route ended once when memory ran short and run again from the last finished step. vdf_glue and vdf_unpack_glue have a fixed die of 100 um by 100 um, because their 1,855 and 2,371 port bits, at about 7 pins per micron of edge, set the die size rather than their cells. `syn/config.mk` gives vdf_mul_glue, with 3,333 port bits, a die of 140 um by 140 um, and vdf_elem_glue, with 1,949 port bits on 9,715 cells, a die of 80 um by 80 um. Timing is OpenSTA on the routed netlist with the parasitics that the flow's final report extracts, at each corner (`make pnr-timing-<partition>`). `syn/cts_hold.tcl`, which the flow loads before CTS for every partition, raises the limit of buffers that the hold repair after CTS may add from the flow's 20% of the instances to 60%. vdf_mul_glue registers about 1,600 of its port bits with no logic in front, and their hold is checked against an ideal launch clock and a capture clock that runs through five buffer levels, so its repair stopped at the old limit with 6,150 buffers and 142 ps of hold violation left. With the new limit it adds 9,883 buffers. Every partition laid out before the change finished its repair under the old limit, which the flow would otherwise have stopped with an error, so the new limit does not change their layouts. Those whose CTS logs were kept added at most 1,108 hold buffers.

## Known issues

Each line gives the issue and its reason. Tests listed in `dv/known_failures.txt` run in `make test` and are reported there without failing CI. The block is not yet claimed as release 1.0, because `make pnr` has not laid out vdf_mul_glue to the end, and the layouts of vdf_lsq and vdf_retire_glue miss setup at the slow corner by 1 ps.

- Remainders whose integer quotient has more than p digits miss the divider figure by one cycle per extra digit, because a radix-10 recurrence yields one digit per cycle. The worst case, at the largest exponent difference, takes 789 cycles in vdf_div for decimal64 and 12,327 for decimal128 (`top_div_latency`). A flush stops it in any cycle.
- The remainder figure of `top_div_latency` (23, 41) rests on one directed operand pair per format, a remainder with p+1 iterations and a p-digit quotient (x = 10^(p-1) at exponent p, y = 10^p - 1). Without it the drawn remainders of that test reach 22 and 40 cycles.
- `make pnr` has not laid out vdf_mul_glue to the end. Its detailed route was ended twice when memory ran short, because the machine holds at most two or three detailed routes of 25,000 to 35,000 cells at once beside synthesis and tests, and a third run has not been made. Its best figures are its synthesis slacks, +193 ps at the slow corner and +37 ps of hold at the fast corner, and its netlist on this tree is equivalent to the one whose layout was started.
- vdf_lsq is routed with no DRC violation and meets hold at both corners and setup at the fast corner, but misses setup at the slow corner by 1 ps (1 ps in total, one output) on the path from `i_src_reg` through the register match, the pick of the youngest match and the data multiplexer to `o_lsq_sb`, which runs from port to port, so the SDC of `make synth` leaves it 40% of the period. This is the second layout of this partition and its best figure. The first, on commit 010bf5f, missed by 8 ps (44 ps in total over 14 outputs) through the tag compares of the old lookup. The lookup now compares no tags: each IQ entry carries the set of LSQ loads older than its operation, and the youngest match is picked with an entry order decoded from the tail register (see Operand select in the microarchitecture manual), which gives +285 ps in `make synth-vdf_lsq` against +112 ps before. In the joined netlists of `make synth` the path runs from registers of vdf_issue back into vdf_issue and meets setup with +579 ps or more.
- vdf_retire_glue is routed with no DRC violation and meets hold at both corners and setup at the fast corner, but misses setup at the slow corner by 1 ps (2 ps in total) on the path from `i_src_reg` through the register match of the 16 CB entries and the pick of the youngest to `o_cb_sb`, which runs from port to port, so the SDC of `make synth` leaves it 40% of the period. This is the first layout of this partition. The pick is still the double search from the tail that vdf_lsq used before its lookup took an entry order decoded from the tail register, which moved the worst path of vdf_lsq from +112 to +285 ps in synthesis, and the same change to the CB pick is the fix. In the joined netlists of `make synth` the path runs from registers of vdf_issue back into vdf_issue and meets setup with +579 ps or more.
- The split of vdf_elem costs 3,325 cells in `make synth`, because the hierarchical synthesis keeps vdf_elem_reduce as a module of its own and shares no logic across its ports, and the worst slack of vdf_elem fell from +424 to +229 ps. The layout partitions of vdf_elem are not affected, because the glue step flattens vdf_elem_reduce into vdf_elem_glue.
- Five rows drawn for the mutant table left it because they do not build. M02 mutates an elaboration check that then stops the build, and M27, M34, M38 and M58 move a generate-loop bound out of range, which slang rejects. Two further draws on such lines were dropped before the table was committed, so ids M60 and M61 are unused. M48, M49, M50, M53 and M68 left because their lines are gone. When the helpers moved into the packages and vdf_add and vdf_elem were split, 47 rows moved with their statements and none left the table. M16, M22, M29 and M30 now mutate vdf_add_special, M65 vdf_elem_reduce and M73 vdf_elem_types_pkg. Where the move rewrote a statement, its row applies the same fault to the new text (M16, M17, M22, M28, M29, M39, M65 and M73). M65 flipped the compare of the state register with the decode state, which now sits on a port connection of vdf_elem_reduce, so the row negates the load condition `i_decode` there instead. M69 to M74 were drawn from the lines that the second area cut of vdf_elem added. M71 clears a flag of vdf_elem in cycles where it is not read, and eqy cannot prove it equivalent, so it is waived with that argument. M73 sets the first carry of the leading-digit sum of W. It survived `unit_elem` until an assertion of vdf_elem_log checked the five-digit estimate against its digits and carry bits. The sum is now a function of vdf_elem_types_pkg that vdf_elem_iter also calls for the first-factor index, so the row reaches both modules, and that assertion still catches it first. M75 to M80 were drawn from the lines that the older-load lookup added to vdf_issue and vdf_lsq. All six come from control files, because that change added no datapath line.
- `ctrl_tput_fma_load15` fails with 0.887 operations per cycle. With load data 15 cycles after dispatch a load reports one cycle after its data and commits one cycle after that, so it holds its LSQ entry for 18 cycles against 16 entries. The interface manual states the throughput condition as data within 13 cycles, where `ctrl_tput_fma` and `top_mul_throughput` measure 1.000.
- Round, holding-line and multiplier bookings of a flushed add, multiply or conversion are not released, because each row of the reservation table holds one bit per cycle, without the tag of the operation that booked it. Those slots stay unused until they pass, and no result is affected. The booked pair of a flushed divide or elementary result is released, because the table keeps the tag and the pair of the one operation in flight in each of those units.
- A borrowed-pass request of an elementary operation is granted in the cycle in which a flush removes that operation, because vdf_elem masks its result request and announcement with the flush but not its pass request. The multiplier cycles booked for that pass go unused and can hold a multiply at the head of the issue queue, and no result is affected.
- A multiply that reaches the head of the issue queue in the five cycles after an elementary operation issues can wait up to five cycles for the array cycles booked for its passes, which also go unused when the argument needs fewer passes.
- A load committed behind a store that waits on load-store-unit backpressure keeps its LSQ entry until that store leaves, because the LSQ allocates entries at its tail in program order and counts them from its head, which stays on the oldest entry that has not left.
- Coverage is Verilator's line coverage, counted from the first release of reset. Verilator 5.052 places no points in packages or in continuous assignments without `?:`, never counts an arm that ends in `return`, and increments the counters of some combinational blocks only in their time-0 evaluation, so those blocks, the generated tables and the constant functions are excluded (`dv/coverage/exclusions.txt` gives each exclusion and its reason). Three arms of vdf_elem are excluded as unreached in operation, each with its argument.
- The three lines of vdf_add that form the stage-1 flags from the invalid flag of vdf_add_special count as unhit in `make coverage`, although every operation of the add pipe passes through them. The cause has not been examined, and no exclusion is listed for them.
- Under roundTiesToEven an elementary result can round to the neighbour of the correctly rounded one when the exact value lies within 7e-6 ulp of a midpoint, the error bound of vdf_elem that the microarchitecture manual derives (*Elementary function numerics*, *Error bounds*). `make accuracy` finds no such result, but `unit_elem` run on fresh vector seeds found two, both decimal128 exp of small negative arguments, where exp lies next to a midpoint: exp(-97E-17) returned 9999999999999990300000000000004705E-34 for 9999999999999990300000000000004704E-34, and exp(-5E-17) returned 9999999999999999500000000000000013E-34 for 9999999999999999500000000000000012E-34. Both results are faithful.
- The drain state of the ln and log10 normalization in vdf_elem, which waits for borrowed passes still in flight after the last step, cannot be entered at the top level, because every pass is granted in the cycle it is requested, which an assertion in vdf_top checks. `unit_elem` enters it by withholding grants, once with a flush arriving in it and once finishing from it, in each format.
- The proofs rest on stated environment windows: results within 6 cycles of allocation for the vdf_retire bound, and for vdf_issue sources ready within 2 cycles, divider and elementary requests within 66 cycles of issue and at most 3 borrowed passes per elementary operation. The issue-order proof compares tags only, with operand and destination fields tied to constants. The cover tasks (about 15 minutes for vdf_retire) are not in CI.
- The step registers of vdf_elem_prod and the operation word of vdf_elem are reset because synthesis folds the hold of the registers that they feed into their update logic, where flops that no step has loaded leave the result unknown in a netlist simulation started from X, although no step reads them before the first load. Other registers without reset could hide the same effect on paths that the gate-level test does not reach.
- `top_smoke` has not run on the netlists of every unit at once, because the Verilator build of the whole netlist had not finished after 47 minutes, so `make gate` runs its shorter Icarus test on the whole netlist instead.
- `.ci/run` took 885 s (14.8 minutes) on 6 cores (`taskset`), in a fresh clone with an empty HOME, on commit df6a6d7, whose RTL and testbench are those of this tree, beside the final steps of one layout (load average 3 to 12): lint 16 s, elab 16 s, test 316 s, coverage 3 s, formal 52 s, formal-sim 9 s, mutants 268 s and accuracy 205 s. Restricted to 2 cores it took 2,901 s (48.4 minutes) on commit c610f07, before the eight tests added since and the draw over the older-load lookup, whose runs add about 15 s to `make test` and six mutant builds to `make mutants` on 2 cores. That is well inside the 120 minutes of CI but not the half hour that the requirements aim at, and `make test` missed the ten minutes on 2 cores (677 s) in that run.
- `make test` and `make coverage` run the coverage-instrumented testbenches, compiled at -O1, or at -O0 for the control, multiplier and rounding testbenches, whose tests take a few seconds, and `make accuracy` runs its own build of the top-level testbench without line coverage. The mutant builds rely on ccache for their speed, and a mutant that renames a temporary of the generated root header (M39) misses the cache and rebuilds its testbench whole.
- vdf_hold, vdf_issue, vdf_lsq and vdf_reserve write the flush test inline instead of calling `flushed` of vdf_pkg. In vdf_hold the call changes the netlist that `make synth-vdf_hold` gives, although not its logic, and vdf_issue and vdf_lsq were being laid out again when the other modules changed. None of this changes a result.
- The top-level core model makes no random flush while a remainder is in flight, and its watchdog then allows 15,000 cycles without progress, because a remainder at a large exponent difference runs for thousands of cycles and would otherwise be flushed and dispatched again without end. Flushes reach a remainder in vdf_div only where a test places them (`top_div_flush_finish`, `top_stress` and the flushes that a test sets on an operation).
- The top-level testbench checks only the tags of reports for operations younger than an operation that is expected to trap, because they are flushed afterwards.
- The top-level testbench sees the value of an elementary result only in its register write at commit, because the report carries no value and the unit may give any of three results. The reports of operations that read such a result are therefore checked at that commit, not when they arrive.
- The reference model's check shares its DPD table source with the model (both from the standard), and tininess of exact results is checked through Python's Subnormal signal. The bit-accurate model of vdf_elem runs in `make elem-model` and in no test of `dv/tests.txt`, because it checks the error bounds of the datapath design rather than the RTL, whose results `make test` and `make accuracy` compare with the reference model.
- slang, Verible, eqy, sby, bitwuzla and yices-smt2 have no Debian package, so `.ci/run` stops on a machine without them.
