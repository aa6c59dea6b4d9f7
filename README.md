# Vilaine-DFPU

Vilaine-DFPU is an IEEE 754-2008 decimal floating-point unit for decimal64 and decimal128 in the DPD and BID encodings, built to sit beside every core of a server processor. The core dispatches decoded operations on an operation lane and loads and stores on a memory lane. The unit keeps its own 32-entry 128-bit register file, reports each completion, and changes registers and flags only when the core commits the operation's tag. The target clock is 384 MHz on ASAP7.

```
 op lane ---> vdf_issue ---> vdf_unpack --+--> vdf_add --> vdf_hold --+
              IQ 8           3 lanes      +--> vdf_mul <----------+   |
              scoreboard     DPD, BID,    |    8/10 cycles        |   |
              reservations   binary64     +--> vdf_div ---------- | --+--> vdf_round ---> vdf_retire ---> completion
              late results   decode       |    digit recurrence   |   |    2/3/4 cycles   CB 16, RF 32x128,   report
                 ^                        +--> vdf_elem ----------+   |    DPD, BID,      status register
                 |                        |    borrowed passes    |   |    binary64       commit x2, flush, trap
                 |                        +--> vdf_bin -----------+   |    encode              |
                 |                        |    binary64, 3 passes     |                        |
                 |                        +--> vdf_cvt ---------------+                        |
 mem lane ---> vdf_lsq 16 <-- load data                     store data (at commit) <-----------+--> load-store unit
                 |---> load completion
```

The interface is specified in the interface manual (*Interface*), the units in the microarchitecture manual (*Microarchitecture*), whose sections *Elementary function numerics* and *Binary64 conversion numerics* give the numerical analysis of exp, ln, log10 and 10^x and of the binary64 conversions, and the review of the architecture in *Design review*. The testbenches and checks are described in the verification manual (*Verification*), and the synthesis and layout flow in the implementation manual (*Implementation*). The manuals are in `doc`. Software sees the status register through `include/vdf_regs.h`.

## Release

This tree is release 1.0 of Vilaine-DFPU with the first two items of the later work of the requirements added: correctly rounded conversion between binary64 and decimal64, and residue checking of the adder and multiplier. It has every unit and feature of the requirements, listed under Features, and no data corruption or hang is known. On this tree `.ci/run` passes (`make lint`, `make elab`, `make test`, `make coverage`, `make formal`, `make formal-sim`, `make mutants` and `make accuracy`), and `make synth` meets setup and hold at the slow and fast corners for the whole block, with every port of the block, `i_rst_n` included, timed at 30% of the period. Each figure under Measured results names the make target that measured it.

The layout partitions are timed against port budgets taken from the joined netlists, with port clocks that follow the block's balanced clock tree, so that the two sides of every path between partitions share one period (*Implementation*, *Port budgets*). Under the budgets of this tree 12 of the 22 partitions have been laid out through detailed routing, and 11 of them meet setup and hold at both corners. vdf_glue misses setup at the slow corner against its budget. `make pnr-timing-block`, which times the routed partitions together with their parasitics and the others as synthesized netlists, finds no failing path at either corner. The other 10 partitions have not been laid out under these budgets, so `make pnr` is not closed on this tree.

Five figures are missed, and the known issues give the reason for each: a remainder whose quotient is longer than the precision takes one more cycle per digit, the LSQ has 16 entries instead of 8, an FMA stream with binary64 conversions mixed in loses one cycle per conversion, `.ci/run` takes longer than the half hour aimed at, and the layout is not closed under the port budgets. The rest of the later work of the requirements is not built: a two-lane decimal64 SIMD mode, pow and the trigonometric functions, and a radix-100 recurrence.

## Features

Every unit of the architecture is in RTL, wired into `vdf_top` and tested at the top level.

- Both lanes, the 8-entry issue queue with its scoreboard over the completion buffer and the older loads, operand bypass from the round output and the load-data port, and the reservation table for round slots, the holding line, the add arrival, the multiplier array, the late results of the divider and the elementary unit, the borrowed passes and announced result of an elementary operation, and the passes and round slots of a binary64 conversion, which are booked ahead so that none of them waits.
- Decode of every bit pattern of the four encodings, including non-canonical declets, out-of-range BID coefficients and NaN payloads.
- Add, subtract, quiet and signaling compare, minimum, maximum, quantize, rescale, round to integral (both), copy, negate and abs.
- Multiply and fused multiply-add on a 34-by-17-digit BCD array with three registered BCD-4221 carry-save sub-trees, one decimal64 operation per cycle, decimal128 in two passes, and exact product-plus-addend alignment before rounding.
- Divide, square root and remainder on a radix-10 recurrence with quotient digits -9 to 9 and a signed-digit residual, each digit applied as a sum of two multiples from {0, 5d, 10d} and {0, d, 2d}, so that no multiple needs an adder.
- exp, ln, log10 and 10^x on the decimal antilogarithm recurrence and its multiplicative normalization, with W and E in carry-save form, a 35-entry first-factor table and a repeated first step, digit selection by rounding against table rows addressed by the step index, tables that stop where the series terms take over, the exp range-reduction estimate inside the unit, the remaining range reduction on borrowed multiplier passes, and a separate path for arguments near 1.
- Conversions between decimal64 and decimal128, between DPD and BID, to and from signed and unsigned 64-bit integers, and to and from packed decimal with digit and sign validation.
- Rounding in the five directions with preferred exponents, clamping, overflow, underflow and subnormal results, and canonical DPD and BID encoding of every result.
- Status read and write with dynamic rounding and trap enables, traps reported at completion and taken at commit, and data exceptions and illegal operations that always trap and write nothing.
- Correctly rounded conversion between binary64 and decimal64 in both directions, in every rounding direction and both decimal encodings, with the binary64 image in the integer field of the operation and of the report. The fine part of the exponent is applied exactly, as a binary shift ahead of the shared BID decoder or a digit shift of the coefficient, and the coarse part picks one of 114 constants of 48 digits, rounded up, whose product with the source takes three borrowed multiplier passes booked at issue. The rounding record is exact or off the rounding boundaries by construction, which an exhaustive continued-fraction search over every exponent proves, and binary64 results are rounded in a fourth stage of vdf_round after the shared BCD-to-binary encoder.
- Residue checking of the coefficient arithmetic of vdf_add and vdf_mul modulo 9. Each checked operation carries a predicted residue from the residues of its inputs and of the digits that its pipe drops into sticky, and vdf_round compares it with the residue of the record it receives. The alignment amounts are computed a second time from the exponents, the subtraction of compare, min and max is checked before it picks, the multiplier digits, stored multiples and decimal128 hold registers carry a parity bit per digit, every borrowed pass is checked in vdf_mul and its verdict joins the owner's record, and carries or digits that fault-free operation cannot produce are errors. A failure completes as trap cause 8, datapath check, ahead of every other cause and whatever the trap enables, so the core can flush and execute the operation again. No latency or throughput changes. The interface manual lists what is checked and what is not (*Interface*, *Datapath check*).
- The 16-entry completion buffer, two commit lanes, the 16-entry load and store queue with stores released at commit, and flush at any tag, including a divide or elementary operation in flight and its borrowed passes.

## Building and testing

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/vdf_top.f`. It also runs `rtl/gen_vdf_elem_pkg.py` and `rtl/gen_vdf_bin_rom.py` and fails unless their output matches the committed vdf_elem and vdf_bin tables byte for byte. |
| `make elab` | Yosys reads the design and checks for latches, loops, undriven and multiply driven nets. |
| `make test` | Builds the nine testbenches side by side and runs every test in `dv/tests.txt`. |
| `make accuracy` | Runs the accuracy targets of the elementary functions and the binary64 conversions through the top-level testbench. |
| `make coverage` | Checks line, branch and cover-point coverage of the RTL on testbenches built with Verilator coverage, reusing the runs of `make test` that are unchanged. |
| `make formal` | SymbiYosys proofs on vdf_retire with a 4-entry buffer and on vdf_issue with its 8-entry queue, side by side. |
| `make formal-sim` | Runs the proved properties as concurrent assertions in Verilator under random legal stimulus. |
| `make mutants` | Applies each mutant of `dv/mutants/mutants.tsv` (deliberate test bugs) and runs the test that catches it, or proves it equivalent with eqy. Each bug of `dv/mutants/planted.tsv` must make its named test fail. |
| `make gate` | Runs the whole block on the netlists of `make synth` in Icarus and compares it with the reference model (not in CI, because it needs the netlists and cell models of the flow). |
| `make model-check` | Checks the C reference model against Python's decimal module, and its binary64 conversions against exact rational arithmetic, in 34 s (not in CI, because it checks the model rather than the RTL, and the model changes seldom). |
| `make bin-search` | Finds the exact smallest distance of the binary64 and decimal64 sources of every exponent range to their rounding boundaries, checks it against the exactness threshold of vdf_bin, and writes the 40 closest sources of each direction to `dv/tests/cases/bin_worst.txt` (not in CI, because it checks the constants rather than the RTL; it takes 13 s). |
| `make elem-model` | Checks the bit-accurate model of the vdf_elem datapath against Python's decimal module (not in CI, because it takes 14 minutes on 2 cores). |
| `make synth` | Synthesizes each unit alone and `vdf_top` with its units as black boxes with the OpenROAD flow for ASAP7 and times them at the slow (WC) and fast (BC) corners (not in CI, because it needs the OpenROAD flow and takes 35 minutes on 8 cores). |
| `make budgets` | Synthesizes every layout partition, joins the netlists and writes the setup and hold arrival time of every partition port into `syn/vdf_budgets.tcl`, which the SDC reads (not in CI, because it needs the OpenROAD flow; it must run again when a partition's ports or the logic next to them change). |
| `make pnr` | Lays out each partition of `PNR_PARTITIONS` through detailed routing and times it with extracted parasitics at both corners (not in CI, because one partition takes 10 minutes to 2 hours). |
| `make pnr-timing-block PNR_DIRS=<folders>` | Times the routed partitions together with their parasitics at both corners, with the block's tree balancing the partitions, and reports the paths inside and between partitions (not in CI, because it needs every layout). |
| `make netlist-check-<partition> GOLD_SYNTH=<folder>` | Checks that the netlist of `make synth-<partition>` is the same as, or equivalent to, the one that was laid out (not in CI, because it needs the netlists of the flow). |

CI runs `.ci/run`, which calls `make lint elab test coverage formal formal-sim mutants accuracy` and prints the time of each target. The tools are Verilator 5.052, slang 11, Verible, Yosys 0.69 with `read_slang`, Python 3.11, gcc and ccache. The proofs and equivalence checks use eqy and sby with the solvers bitwuzla and yices-smt2 (Yices 2). `make synth`, `make pnr` and `make gate` need `FLOW_HOME` to name the `flow` folder of the OpenROAD flow scripts, and OpenROAD 26Q2, OpenSTA 3.1.0 and Icarus Verilog 13.0 on the path.

## Measured results

### Latency and throughput

Pairs of figures are decimal64 and decimal128.

| Figure | Target | Measured | Make target | Test |
|---|---|---|---|---|
| add, cycles in vdf_add | 4, 5 | 4, 5 | `make test` | top_latency |
| add, dispatch to report | 10, 12 (interface manual) | 10, 12 (13 with two BID sources) | `make test` | top_latency |
| multiply and FMA, cycles in vdf_mul | 8, 10 | 8, 10 | `make test` | top_mul_latency |
| multiply and FMA, dispatch to report | 14, 17 (interface manual) | 14, 17 (18 and 19 with two and three BID sources) | `make test` | top_mul_latency |
| divide, cycles in vdf_div (worst over hard operands) | at most 24, 44 | 23, 41 | `make test` | top_div_latency |
| square root, cycles in vdf_div | at most 24, 44 | 21, 39 | `make test` | top_div_latency |
| remainder with at most p quotient digits, cycles in vdf_div | at most 24, 44 | 23, 41 | `make test` | top_div_latency |
| remainder with more than p quotient digits, cycles in vdf_div | 24, 44 (missed, see the known issues); the interface manual adds one cycle per digit beyond p, 791 and 12,331 at the largest exponent difference | 789, 12,327 at the largest exponent difference | `make test` | top_div_latency |
| remainder with more than p quotient digits, dispatch to report | 30, 51 plus one per digit beyond p (interface manual), 797 and 12,339 (two BID sources) at the largest exponent difference | 795, 12,335 (BID) at the largest exponent difference | `make test` | top_div_latency |
| exp, cycles in vdf_elem (worst) | at most 48, 100 | 39, 58 | `make test` | top_elem_latency |
| 10^x, cycles in vdf_elem | at most 48, 100 | 39, 58 | `make test` | top_elem_latency |
| ln and log10, cycles in vdf_elem | at most 48, 100 | 43, 61 | `make test` | top_elem_latency |
| elementary functions, dispatch to report (worst) | at most 54, 107 (interface manual) | 49, 68 | `make test` | top_elem_latency |
| exp and 10^x among FMA, decimal128 multiply and mixed streams, cycles in vdf_elem (worst) | at most 48, 100 | 39, 58 | `make test` | top_elem_contention |
| ln and log10 among FMA, decimal128 multiply and mixed streams, cycles in vdf_elem (worst) | at most 48, 100 | 43, 61 | `make test` | top_elem_contention |
| exp and 10^x with passes and result delayed longest, cycles in vdf_elem (worst) | at most 48, 100 | 39, 58 | `make test` | top_elem_worst |
| exp with \|x\| < 1 with passes and result delayed longest, cycles in vdf_elem (worst) | at most 48, 100 | 28, 46 | `make test` | top_elem_worst |
| ln and log10 with passes and result delayed longest, cycles in vdf_elem (worst) | at most 48, 100 | 43, 61 | `make test` | top_elem_worst |
| exp and 10^x, cycles in vdf_elem in every top-level test (worst) | at most 39, 58 (interface manual) | 39, 58 | `make test` | every top_* test |
| ln and log10, cycles in vdf_elem in every top-level test (worst) | at most 43, 61 (interface manual) | 43, 61 | `make test` | every top_* test |
| conversions, cycles in vdf_cvt | 3 | 3 | `make test` | top_cvt_latency |
| conversions, dispatch to report | 9, 10 (interface manual) | 9, 10, and 10 for every to-integer conversion | `make test` | top_cvt_latency |
| binary64 to decimal64, cycles in vdf_bin and in vdf_round | 15, 2 (interface manual) | 15, 2 | `make test` | top_bin_latency |
| decimal64 to binary64, cycles in vdf_bin and in vdf_round | 15, 4 (interface manual) | 15, 4 | `make test` | top_bin_latency |
| binary64 conversions, dispatch to report (to decimal64, to binary64) | at most 24 from issue; 21, 23 from dispatch (interface manual) | 21, 23 from dispatch into an empty queue | `make test` | top_bin_latency |
| independent stream of binary64 conversions | one per 3 cycles (3 passes) | one per 3.00 cycles | `make test` | top_bin_latency |
| FMA stream with a binary64 conversion in every fourth item | no cycle beyond the array cycles, 144 cycles for 72 FMAs and 24 conversions | 168 cycles (missed, see the known issues) | `make test` | top_bin_fma_mix |
| decimal64 adds with one load per cycle | 1 per cycle | 1.000 | `make test` | top_throughput |
| decimal64 FMA with one load per cycle, real multiplier | 1 per cycle | 1.000 (data after 13 cycles) | `make test` | top_mul_throughput |
| F F F F A pattern, real pipes | 1 per cycle | 1.000 | `make test` | top_mul_throughput |
| random add and FMA mix, real pipes | 1 per cycle | 1.000 | `make test` | top_mul_throughput |
| decimal64 FMA with one load per cycle, modelled pipes | 1 per cycle | 1.000 (data within 13 cycles) | `make test` | ctrl_tput_fma |
| decimal64 FMA with one load per cycle, modelled pipes | 1 per cycle | 0.887 (data at 15 cycles) | `make test` | ctrl_tput_fma_load15 |

`top_elem_worst` places multiplies and adds where the booking rules make the borrowed passes and the result request wait longest, over all alignments. The monitor that checks the bound is bound into every top-level test, and so holds each test that issues elementary operations, `top_stress` and `top_regpress` among them.

### Accuracy

| Figure | Target | Measured | Make target |
|---|---|---|---|
| elementary functions, decimal64, rounded results | faithful, 99.9% correctly rounded | 195,580, all correctly rounded, none unfaithful | `make accuracy` |
| elementary functions, decimal64, exact and special arguments | the interface manual's rule | 4,420, none wrong | `make accuracy` |
| elementary functions, decimal128, rounded results | faithful, 99.9% correctly rounded | 49,337, all correctly rounded, none unfaithful | `make accuracy` |
| elementary functions, decimal128, exact and special arguments | the interface manual's rule | 663, none wrong | `make accuracy` |
| binary64 to decimal64, 200,000 fixed-seed arguments over all exponents and the five directions | every result correctly rounded | 200,000 correctly rounded, none wrong | `make accuracy` |
| decimal64 to binary64, 200,000 fixed-seed arguments over all exponents and the five directions | every result correctly rounded | 200,000 correctly rounded, none wrong | `make accuracy` |
| reference model against Python's decimal module, and its binary64 conversions against exact fractions | no mismatch | 693,138 cases, 0 failed | `make model-check` |
| closest binary64 to decimal64 source to a rounding boundary, over the exactness threshold of vdf_bin | at least 1 | 90.7 (0x1733E07D2C0CB1E9) | `make bin-search` |
| closest decimal64 to binary64 source to a rounding boundary, over the exactness threshold of vdf_bin | at least 1 | 8.4e11 (3743626360493413E-165) | `make bin-search` |

The accuracy figures were measured by `make accuracy` in `.ci/run` on commit fa518c1, whose RTL is that of this tree, and are the same as before residue checking.

### Datapath check

| Figure | Target | Measured | Make target | Test |
|---|---|---|---|---|
| cause 8 without an injected fault, every top-level test and accuracy run | none | none | `make test`, `make accuracy` | every top_* test |
| inexact effective subtractions of add, subtract and FMA, every alignment distance, direction, format and encoding | no cause 8, every result as the reference model | 15,376 operations, none | `make test` | top_residue_subtract |
| silent flips of digit registers (BCD and BCD-4221 data, multiples and multiplier digits) | none | none of 8,814 classified (209 masked and 1,639 detected in vdf_add, the holding line and vdf_round, 523 and 5,585 in vdf_mul, 816 detected in the borrowed passes, 42 detected in the directed cases, whose 2 other flips are flushed before commit) | `make test` | top_fault_add, top_fault_mul, top_fault_pass, top_fault_directed |
| bits of the checked registers flipped in CI | every bit at least once | every bit of every register of the fault table | `make test` | top_fault_add, top_fault_mul, top_fault_pass |
| time of the four fault tests on 2 cores | at most 3 minutes | 77.2 s (13.9, 49.7, 13.0 and 0.6 s, with a load average of about 15) | `make test` | top_fault_* |
| silent flips of residue, alignment, selection and control registers | counted and printed | 7 of 1,213 classified (see the known issues) | `make test` | top_fault_add, top_fault_mul, top_fault_pass |
| review findings 16 to 19 with their flips, cause 8 priority, bypass, flush, both commit lanes and reset | detected, or no trap after a flush | all as expected | `make test` | top_fault_directed |
| residue tree at every length from 1 to 70 digits in both digit codes | no mismatch | 29,040 checks, none failed | `make test` | unit_residue |
| cause 8 ahead of every other cause, records that fail their check in each result kind | as the interface manual | 42,599 checks pass, 360 of them failed records | `make test` | unit_round |

The fault figures are the counts that the four fault tests print in `make test` on this tree. Only operations that the check covers are flipped (finite or zero operands and result), one flip in flight at a time. A detected operation traps with cause 8 at its own commit with no register or flag change, and the core model flushes and executes it again against the reference model. The verification manual describes the campaign (*Verification*, *Datapath check*).

### Coverage

| Figure | Target | Measured | Make target |
|---|---|---|---|
| RTL line coverage | 90% | 97.9% (3,206 of 3,276) | `make coverage` |
| RTL branch coverage | 90% | 99.9% (1,509 of 1,511) | `make coverage` |
| cover points of the top level | every point hit | 46 of 46 | `make coverage` |

Coverage was measured by `make coverage` in `.ci/run` on commit fa518c1, whose RTL, tests and exclusions are those of this tree, over all tests, counted from the first release of reset. The figures are taken after 66 listed exclusions (1,607 lines and 1,361 branch arms, most of them the generated constant tables). Before residue checking every line and branch was hit or excluded. The unhit lines of this tree are mostly the constant functions of vdf_residue and the residue table of vdf_mul, which run only at elaboration, and blocks of vdf_mul_subtree, vdf_mul_array, vdf_bin and vdf_round that Verilator counts only at time 0, as for the excluded blocks. They have not been excluded, because each would need its reason checked, and the two unhit branch arms are those of the pass-verdict condition in vdf_bin's stage records, a block that Verilator also counts only at time 0.

### Formal

| Figure | Target | Measured | Make target |
|---|---|---|---|
| commit order and commit-only changes in vdf_retire, 4-entry buffer | proved | proved by k-induction, depth 10 | `make formal` |
| commit bound in vdf_retire, 4-entry buffer | proved | commit or flush within 15 cycles of allocation (k-induction, depth 4) | `make formal` |
| issue order and exactly-once issue in vdf_issue, 8 entries | proved | proved by k-induction | `make formal` |
| issue bound of the head in vdf_issue | proved | 94 cycles | `make formal` |
| issue bound of every accepted operation in vdf_issue | proved | 759 cycles | `make formal` |
| proved properties of vdf_retire as assertions, 20,000 random cycles | pass | 8,219 commits, no assertion failed | `make formal-sim` |
| proved properties of vdf_issue as assertions, 20,000 random cycles | pass | 8,657 issues, 175 of them binary64 conversions, beside 5,821 loads and stores, no assertion failed | `make formal-sim` |

The commit bound holds when results arrive within 6 cycles and a ready head commits within 3. The issue bounds hold when sources are ready within 2 cycles, the divider and elementary unit make their last request within 66 cycles of issue, and an elementary result is announced 20 cycles before its request. They are proved by k-induction at depths 20 and 1.

### Gate level

| Figure | Target | Measured | Make target |
|---|---|---|---|
| control outputs of the whole-block netlist | every control output known | 9,070 checks passed, 0 failed | `make gate` |
| results of the whole-block netlist | every result as the reference model | 156 checks passed, 0 failed | `make gate` |

The netlists are those of `make synth` on this tree's RTL (see *Synthesis*), and the reference model finds no cause 8 among their results. The run goes from X through one reset cycle, then runs 31 operations on both lanes, 6 of them binary64 conversions, with 9 paired dispatches, a flush, 2 traps and 4 store holds under backpressure. Every paired dispatch, flush, trap and held store was sent, and the same run without reset is caught.

### Mutants

| Figure | Target | Measured | Make target |
|---|---|---|---|
| mutants caught by their tests | every mutant caught or proved equivalent | 95 of 102 | `make mutants` |
| mutants proved equivalent with eqy | | 5 (M19, M66, M83, M102, M108) | `make mutants` |
| mutants waived | at most two | 2 (M56, M71) | `make mutants` |
| planted bugs caught | every planted bug caught | 7 of 7 (P01 to P07) | `make mutants` |

The deliberate test bugs of the table have 102 rows in vdf_issue, vdf_unpack, vdf_add, vdf_mul, vdf_div, vdf_elem, vdf_cvt, vdf_bin, vdf_round, vdf_lsq and vdf_retire, and none in vdf_hold or vdf_top. Each draw takes half its rows from control and half from datapath files, except the draws over the two producer lookups, which added control lines only. M99 to M114 were drawn from the lines that residue checking added, with vdf_round, vdf_round_pkg, vdf_round_bin, vdf_elem, vdf_bin and vdf_mul as control files. P06 and P07 are planted by hand: a subtract prediction that ignores the left-out carry, which `top_residue_subtract` catches, and multiply records without a check, which `top_fault_mul` catches. M110 is caught by a directed case of `top_fault_directed` that expects cause 8 for a single flip above the first-pass merge, which the campaign drops whole. The figures come from `.ci/run` on commit fa518c1, whose RTL and tests are those of this tree.

### Synthesis

"Alone" is the unit synthesized and timed by itself against the budgets of its ports (*Implementation*, *Port budgets*), with 150 ps of ideal clock latency for setup and 60 ps for hold. A hold figure alone below 0 is a port path that the hold repair after CTS fixes. "In vdf_top" is the slack of its endpoints in the joined netlists of the whole block, timed with the ports of `vdf_top` only.

| Design | Cells | Area (um^2) | Setup WC alone (ps) | Hold BC alone (ps) | Setup WC in vdf_top (ps) | Hold BC in vdf_top (ps) |
|---|---|---|---|---|---|---|
| vdf_issue | 12,374 | 1,628 | 115 | -1 | 661 | 37 |
| vdf_unpack | 54,781 | 7,045 | 137 | 15 | 762 | 48 |
| vdf_add | 19,096 | 2,587 | 59 | 14 | 665 | 37 |
| vdf_hold | 4,544 | 731 | 112 | 29 | 1,707 | 50 |
| vdf_mul | 122,796 | 16,270 | 102 | -1 | 727 | 37 |
| vdf_div | 34,459 | 3,867 | 37 | 23 | 37 | 47 |
| vdf_elem | 104,739 | 11,467 | 102 | 24 | 318 | 47 |
| vdf_cvt | 2,365 | 388 | 108 | 23 | 1,660 | 49 |
| vdf_bin | 22,824 | 2,788 | 109 | 26 | 1,496 | 50 |
| vdf_round | 27,652 | 3,282 | 208 | 28 | 209 | 49 |
| vdf_retire | 84,072 | 9,767 | 74 | -11 | 575 | 50 |
| vdf_lsq | 33,727 | 3,948 | 194 | -1 | 1,033 | 52 |
| vdf_top glue | 1,147 | 135 |  |  | 940 | 233 |
| whole block | 524,576 | 63,904 |  |  | 37 | 37 |

| Whole block | Setup worst (ps) | Setup total negative (ps) | Hold worst (ps) | Hold total negative (ps) |
|---|---|---|---|---|
| WC | 37 | 0 | 71 | 0 |
| BC | 992 | 0 | 37 | 0 |

These figures come from `make synth` on commit 5fd9926, whose RTL, SDC and budgets are those of this tree. vdf_hold and the glue of vdf_top were synthesized on that commit, and the other units on commit 0340835, whose RTL for them is the same. The whole block meets 384 MHz at both corners with `i_rst_n` timed at 30% of the period like every other input. The worst setup path is still the residual of vdf_div (+37 ps). Zeroing the holding line's record while it is not valid added 16 cells to vdf_hold and removed 34 from the glue of vdf_top. Residue checking grew the block by 19,246 cells over the 505,330 of the tree without it (`make synth` on commit abf2832), against the 20,000 of its budget. vdf_bin with its tables takes 22,824 cells against the 25,000 of its budget, and its two constant tables hold 23,256 bits against 24 kbits.

### Layout

Each partition is laid out by `make pnr` and signed off at both corners by `make pnr-timing-<partition>`, which reads the routed netlist with its extracted parasitics, `syn/constraint.sdc` and the budgets of this tree, and moves the port clocks to the midpoints of the routed tree. The partitions laid out on commit 11bd8f6 have the RTL of this tree, and the budgets of up to 218 of their ports have moved since by at most 46 ps, so the table gives them signed off against this tree's budgets. The cells include the tap cells and the buffers of timing repair, and no partition has an unrouted net or a router DRC violation. The tree latency is the range of clock arrival over the flops at each corner. The port clock shift is the amount by which sign-off moves the port clocks for setup and for hold (*Implementation*, *Port budgets*).

| Partition | Commit | Cells | Area (um^2) | Utilization | WC setup worst (ps) | WC setup total (ps) | BC hold worst (ps) | BC hold total (ps) | WC hold worst (ps) | BC setup worst (ps) | Hold buffers | Tree latency WC, BC (ps) | Port clock shift setup, hold (ps) |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| vdf_hold | 2b4c8c1 | 5,613 | 812 | 56% | 33 | 0 | 43 | 0 | 15 | 200 | 271 | 129-147, 65-76 | -12, 11 |
| vdf_cvt | 11bd8f6 | 3,264 | 449 | 59% | 55 | 0 | 43 | 0 | 18 | 200 | 275 | 118-136, 60-71 | -23, 5 |
| vdf_round | 5fd9926 | 27,896 | 3,288 | 50% | 63 | 0 | 47 | 0 | 23 | 323 | 152 | 136-175, 77-108 | 5, 32 |
| vdf_lsq | 5fd9926 | 33,688 | 4,010 | 51% | 51 | 0 | 53 | 0 | 34 | 143 | 0 | 181-206, 107-124 | 44, 56 |
| vdf_unpack_lane | 11bd8f6 | 9,185 | 1,134 | 52% | 68 | 0 | 30 | 0 | 14 | 201 | 53 | 106-128, 58-73 | -33, 5 |
| vdf_unpack_glue | 11bd8f6 | 6,564 | 587 | 7% | 24 | 0 | 14 | 0 | 17 | 119 | 1,022 | 120-147, 69-89 | -16, 19 |
| vdf_mul_subtree | 5fd9926 | 19,535 | 2,380 | 53% | 172 | 0 | 55 | 0 | 14 | 169 | 1,028 | 124-146, 71-88 | -15, 20 |
| vdf_mul_sum | 11bd8f6 | 29,788 | 3,806 | 52% | 57 | 0 | 24 | 0 | 23 | 53 | 593 | 167-199, 95-120 | 33, 48 |
| vdf_retire_glue | 5fd9926 | 27,604 | 3,425 | 52% | 45 | 0 | 18 | 0 | 19 | 183 | 375 | 164-192, 94-111 | 28, 43 |
| vdf_elem_final | 5fd9926 | 5,518 | 562 | 53% | 600 | 0 | 26 | 0 | 14 | 599 | 5 | 99-120, 47-56 | -40, -9 |
| vdf_elem_glue | 5fd9926 | 11,422 | 1,315 | 27% | 53 | 0 | 29 | 0 | 20 | 197 | 5 | 122-153, 67-89 | -12, 18 |
| vdf_glue | 5fd9926 | 4,628 | 362 | 4% | -59 | -611 | 10 | 0 | 66 | 99 | 217 | no flops | no flops |

vdf_issue, vdf_add, vdf_bin, vdf_div, vdf_unpack_convert, vdf_mul_glue, vdf_regfile_slice, vdf_elem_iter, vdf_elem_prod and vdf_elem_log have not been laid out under the budgets of this tree (see the known issues). The deepest tree is that of vdf_mul_glue, whose midpoint was about 350 ps at the slow corner after CTS, and the interface manual gives the block's insertion delay that it sets.

`make pnr-timing-block` timed the 12 routed partitions above together with their parasitics, and the other partitions as the synthesized netlists of `make budgets` without parasitics, with the block's tree balancing every partition at 150 ps (WC) and 60 ps (BC), 30 ps of wire on every boundary arc and 10 ps of skew off every crossing path. It took 4.9 minutes and 3.4 GB. The worst path inside a partition is the residual of vdf_div, a synthesized netlist. The worst crossing setup path runs from the valid bit of vdf_add through the holding line and vdf_glue into vdf_round (+128 ps), and the worst crossing hold paths run from block inputs into synthesized partitions (+2.5 ps at WC), or into routed ones (+9.1 ps).

| Corner | Check | Paths inside a partition, worst (ps) | Paths between partitions, worst (ps) | Total negative (ps) |
|---|---|---|---|---|
| WC | setup | 37.0 | 127.6 | 0 |
| WC | hold | 56.0 | 2.5 | 0 |
| BC | setup | 1375.8 | 830.3 | 0 |
| BC | hold | 26.2 | 54.7 | 0 |

The path of vdf_glue that misses its budget, from the holding line's record to the round input, meets the period in this run, with vdf_round laid out and vdf_add synthesized. No ECO or metal-change scripts exist for any layout.

## Known issues

Each line gives the issue and its reason. Tests listed in `dv/known_failures.txt` run in `make test` and are reported there without failing CI.

- The layout is not closed, after the second and last attempt at closing it under port budgets (*Layout*). vdf_glue misses setup at the slow corner by 59 ps against its budget on the round merge, from the holding line's record to the round input. The glue is a die of 100 um whose port bits set its size, and its feed-through paths cross it through about 100 ps of wire and buffers, while the budgets give a partition that a path only crosses a small share of the path's slack. The same path meets the period in `make pnr-timing-block`. Closing it against the budgets needs the round merge moved into vdf_round, or a fixed share for each partition on a path, and the second changes every budget and so every layout. vdf_issue, vdf_add, vdf_bin, vdf_div, vdf_unpack_convert, vdf_mul_glue, vdf_regfile_slice, vdf_elem_iter, vdf_elem_prod and vdf_elem_log have not been laid out under the budgets of this tree. Detailed routing of the large partitions takes 8 to 15 GB each, so the machine's 23 GB let only two run at once, and the layouts had to be started again twice as the budgets were corrected. vdf_mul_glue needs about 15 GB in detailed routing and was stopped by the memory limit twice.
- The budgets and `make pnr-timing-block` rest on two conditions on the block's own tree and wiring, which no layout here checks, because the block has no top-level layout (*Implementation*, *Port budgets*). The tree must put the midpoint of every partition's flops at the same time within 10 ps at each corner. The partition trees have latency ratios between the fast and slow corner of 0.55 to 0.70, so a tree balanced at the slow corner would leave them 20 to 51 ps apart at the fast corner, of which only 10 ps are charged. The wire between two partition pins must add at most 30 ps, which a BUFx2 port buffer meets for about 50 um of wire.
- The glue step numbers the unnamed ports of a glue (n1 to n6) in an order that changes from run to run, and can change the order of its ports, because Yosys's submod and splitnets visit wires in the order of their memory addresses. That is why a fresh `make budgets` gave some entries of `syn/vdf_budgets.tcl` differently. The layouts of vdf_unpack_glue and vdf_elem_glue numbered their unnamed ports otherwise than the committed table, so `make pnr-timing-<partition>` applies the entries of some of those ports to others. Timed with the entries matched to the nets that they connect, both still meet setup and hold (vdf_elem_glue +53 ps setup and +37 ps hold). A glue step that names those ports by the partition pins that they drive gives the same files in six builds, but it renumbers the ports of every glue, which needs new budgets and new glue layouts, so it is not in this tree.
- The port budgets are slow-corner arrival times used at both corners, because one SDC serves both, so setup at the fast corner is pessimistic on port paths, and hold at the slow corner uses the fast-corner shift of the port clocks.
- The datapath check covers operations on finite operands with a finite or zero result, as the architecture defines it (*Interface*, *Datapath check*). A flip in the payload of a NaN result, or in any register of an operation with a NaN or infinite operand, commits a wrong result without a trap. The fault campaign therefore flips only covered operations, and counted 1,445 skipped operations in its three campaigns.
- The fault campaign found 7 silent flips outside the digit registers, which the check does not promise to catch: 3 of `u_add.s1_eff_sub_r` and 1 of `u_add.s1_a_is_hi_r` on compare and minimum, whose flipped select takes the other operand or sign with a consistent residue, 2 of the exponent register `u_add.s1_hi_exp_r`, which moves the result exponent, and 1 of `u_mul.u_sum.norm_negative_r`, which picks the sign of the result (`make test`, top_fault_add and top_fault_mul). A flip of a sticky bit of an effective addition, or of the pass kind that tells the low pass of a decimal128 multiply to merge the high pass, can be silent in the same way (the second when the high product's residue is 0), although the campaign has not seen one.
- The fault tests run with every RTL assertion off, because a flip breaks data invariants that the assertions state for fault-free operation, and Verilator 5.052 ignores the scope argument of `$assertoff`. The scoreboard and the invariant monitors stay on.
- The flip engine writes a register at the falling edge after the testbench has sampled the cycle. That order rests on the way Verilator schedules the two processes, which the language standard leaves open. `top_fault_directed` checks it on a register trace in every run.

- Remainders whose integer quotient has more than p digits miss the divider figure by one cycle per extra digit, because a radix-10 recurrence yields one digit per cycle. The worst case, at the largest exponent difference, takes 789 cycles in vdf_div for decimal64 and 12,327 for decimal128 (`make test`, top_div_latency). A flush stops it in any cycle.
- The remainder figure of `top_div_latency` (23, 41) rests on one directed operand pair per format (x = 10^(p-1) at exponent p, y = 10^p - 1), a remainder with p+1 iterations and a p-digit quotient. Without it the drawn remainders of that test reach 22 and 40 cycles.
- The split of vdf_elem costs 3,325 cells in `make synth`, because the hierarchical synthesis keeps vdf_elem_reduce as a module of its own and shares no logic across its ports. The worst slack of vdf_elem fell from +424 to +229 ps. The layout partitions of vdf_elem are not affected, because the glue step flattens vdf_elem_reduce into vdf_elem_glue.
- Five drawn mutants (M02, M27, M34, M38 and M58) are not in the table of `make mutants`, because they do not build. The verification manual gives the reason for each, and the other rows that left the table (*Verification*, *Mutants*).
- The LSQ has 16 entries, not the 8 of the requirements, because a load holds its entry until it commits in program order, about 16 cycles behind an FMA stream. With 8 entries dispatch stalls to about 0.5 operations per cycle on a stream of FMAs with one load each (*Design review*).
- `ctrl_tput_fma_load15` fails with 0.887 operations per cycle (`make test`). With load data 15 cycles after dispatch, a load reports one cycle after its data and commits one cycle after that, so it holds its LSQ entry for 18 cycles against 16 entries. The interface manual states the throughput condition as data within 13 cycles, where `ctrl_tput_fma` and `top_mul_throughput` measure 1.000.
- An FMA stream with a binary64 conversion in every fourth item takes 168 cycles for 72 FMAs and 24 conversions, against 144 for the array cycles alone (`make test`, top_bin_fma_mix, listed in `dv/known_failures.txt`). The passes of a conversion start two cycles after the array cycle that a multiply issued in the same cycle would take, because vdf_bin builds its first pass operand from the decoded source and a table lookup. Issue takes one operation per cycle, so no other operation can use the array cycle of the conversion's own issue slot. Closing the gap needs the first pass operand ready in the cycle in which a multiply's operands reach the array, with the constant looked up during decode, and that has not been built. An independent stream of conversions sustains one per 3 cycles, as its target asks.
- A divide result, and an elementary result that asks too early to be announced, waits at most 21 cycles in decimal64 and 20 in decimal128 for a round slot, against 15 and 14 before the binary64 conversions. The lead of an announced elementary result grew from 14 to 20 cycles so that its round slot lies beyond the round exit that issue books for a conversion, and the late bookings lie beyond that lead. The wait adds to the dispatch-to-report time of such a result, not to its cycles in vdf_div or vdf_elem.
- An exact binary64 to decimal64 result takes the exponent closest to 0 that its coefficient allows (*Interface*). The convertFormat clause of the standard has not been read, because no copy of the standard is available to the project, so this rule rests on the architecture and agrees with Python's `Decimal.from_float`, which `make model-check` compares the model with.
- A review of the conversion RTL left two points open. The first would change netlists that have been laid out, and the second reaches beyond the conversion and was left for a later change. The datapath registers of vdf_bin load in every cycle without an enable, so they also follow the products of elementary passes on the shared product bus and cost power. A borrowed pass marks its owner through the result-kind field of its record.
- The generated table of factor numbers, indexed by the two leading coefficient digits, is written into both vdf_elem_c1_rom and vdf_elem_log_first_rom, because it left the generated package when vdf_elem_pkg became hand-written. One table module for it would change the netlists of the vdf_elem partitions, which keep their release 1.0 layouts.
- Round, holding-line and multiplier bookings of a flushed add, multiply or conversion are not released, because each row of the reservation table holds one bit per cycle, without the tag of the operation that booked it. Those slots stay unused until they pass, and no result is affected. The booked pair of a flushed divide or elementary result is released, because the table keeps the tag and the pair of the one operation in flight in each of those units.
- A borrowed-pass request of an elementary operation is granted in the cycle in which a flush removes that operation, because vdf_elem masks its result request and announcement with the flush but not its pass request. The multiplier cycles booked for that pass go unused and can hold a multiply at the head of the issue queue. No result is affected.
- A multiply that reaches the head of the issue queue in the five cycles after an elementary operation issues can wait up to five cycles for the array cycles booked for its passes. Those cycles also go unused when the argument needs fewer passes.
- A load committed behind a store that waits on load-store-unit backpressure keeps its LSQ entry until that store leaves. The LSQ allocates entries at its tail in program order and counts them from its head, which stays on the oldest entry that has not left.
- Coverage is Verilator's line coverage, and Verilator 5.052 leaves some code without points or counts it only at time 0. Those blocks, the generated tables and the constant functions are excluded, and `dv/coverage/exclusions.txt` gives each exclusion and its reason (`make coverage`). Three arms of vdf_elem are excluded as unreached in operation, each with its argument.
- Under roundTiesToEven an elementary result can round to the neighbour of the correctly rounded one when the exact value lies within 7e-6 ulp of a midpoint, which is the error bound of vdf_elem (*Microarchitecture*, *Elementary function numerics*, *Error bounds*). `make accuracy` finds no such result, but `unit_elem` on fresh vector seeds found two faithful ones, both decimal128 exp of small negative arguments next to a midpoint. exp(-97E-17) returned 9999999999999990300000000000004705E-34 for 9999999999999990300000000000004704E-34, and exp(-5E-17) returned 9999999999999999500000000000000013E-34 for 9999999999999999500000000000000012E-34. Both are kept in `dv/tests/cases/elem_midpoint.txt`, where `top_elem_midpoint` checks them faithful and prints them as not correctly rounded.
- The drain state of the ln and log10 normalization in vdf_elem, which waits for borrowed passes still in flight after the last step, cannot be entered at the top level. Every pass is granted in the cycle it is requested, which an assertion in vdf_top checks. `unit_elem` enters the state by withholding grants, once with a flush arriving in it and once finishing from it, in each format.
- The bounds of `make formal` hold only inside the environment windows given with the formal results, and those of vdf_issue also assume at most 3 borrowed passes per elementary operation. The issue-order proof compares tags only, with operand and destination fields tied to constants.
- The cover tasks of the proofs are not in CI, because they take about 15 minutes for vdf_retire.
- The step registers of vdf_elem_prod and the operation word of vdf_elem are reset, although no step reads them before the first load. Synthesis folds the hold of the registers that they feed into their update logic, and unloaded flops would leave the result unknown in a netlist simulation started from X. Other registers without reset could hide the same effect on paths that `make gate` does not reach.
- `top_smoke` has not run on the netlists of every unit at once, because the Verilator build of the whole netlist had not finished after 47 minutes. `make gate` runs its shorter Icarus test on the whole netlist instead.
- `.ci/run` took 4,398 s (73.3 minutes) on 2 cores with an empty HOME (commit fa518c1), against the half hour that the requirements aim at. It ran pinned to 2 cores while layouts loaded the other cores of the machine, with a load average of 13 to 17, so the figure is longer than on an idle machine (2,057 s before residue checking). It is inside the 120 minutes of CI. `make test` took 769 s of it, over its ten minutes, `make mutants` 2,357 s and `make accuracy` 1,014 s, and those targets have not been shortened (*Verification*, *Continuous integration*).
- `make test` runs the coverage-instrumented testbenches of `make coverage`, compiled at -O1 or -O0, and `make accuracy` runs its own build of the top-level testbench without line coverage. The mutant builds of `make mutants` rely on ccache for their speed. A mutant that renames a temporary of the generated root header (M39) misses the cache and rebuilds its testbench whole.
- The top-level core model makes no random flush while a remainder is in flight, and its watchdog then allows 15,000 cycles without progress. A remainder at a large exponent difference runs for thousands of cycles and would otherwise be flushed and dispatched again without end. Flushes reach a remainder in vdf_div only where a test places them (`top_div_flush_finish`, `top_stress` and the flushes that a test sets on an operation).
- The top-level testbench checks only the tags of reports for operations younger than an operation that is expected to trap, because they are flushed afterwards.
- The top-level testbench sees the value of an elementary result only in its register write at commit, because the report carries no value and the unit may give any of three results. The reports of operations that read such a result are therefore checked at that commit, not when they arrive.
- `make model-check` takes its DPD table from the same source as the reference model (both from the standard), and it checks tininess of exact results through Python's Subnormal signal. The bit-accurate model of vdf_elem runs in `make elem-model` and in no test of `dv/tests.txt`, because it checks the error bounds of the datapath design rather than the RTL. `make test` and `make accuracy` compare the results of the RTL with the reference model.
- slang, Verible, eqy, sby, bitwuzla and yices-smt2 have no Debian package, so `.ci/run` stops on a machine without them.
