Design review
=============

The architecture was reviewed before design work against the requirements alone, by working concrete cases through it. A second pass through the architecture added three cases. The rework of vdf_elem, vdf_unpack and the issue-queue entry was reviewed in the same way against the requirements, the architecture and the changed manuals, and so were the booking of elementary passes and results, the lookup of LSQ producers by older-load sets, the plan of the binary64 conversions and the architecture of residue checking. Each row gives the failing case, its severity, the change made, and the test or run that covers it. Test names refer to ``dv/tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An 8-entry LSQ fills when a load is dispatched beside every decimal64 FMA, because each load holds its entry for 16 cycles until it commits in order, so dispatch stalls to about 0.5 operations per cycle.
     - high
     - The LSQ has 16 entries. The interface manual states the throughput conditions.
     - ``top_mul_throughput`` (decimal64 FMA stream with one load per cycle through the real multiplier), ``ctrl_tput_fma`` and ``ctrl_tput_add`` (modelled pipes), ``top_throughput`` (decimal64 adds with loads); ``ctrl_tput_fma_load15`` fails, see the known issues
   * - A decimal128 add issued at cycle 0 and a decimal64 add issued at cycle 2 leave vdf_round in the same cycle, and so do a decimal128 FMA and a decimal64 FMA three apart.
     - high
     - Issue books both the round entry and the round exit cycle. Late results wait for a cycle with both free.
     - ``ctrl_review_round_exit`` and ``ctrl_review_fma_exit`` (directed spacings, one result per cycle asserted); ``top_random``
   * - A store committed beside a younger writer of its register takes the new value.
     - high
     - Only the older lane's write is bypassed, and only into a store in the younger lane.
     - ``ctrl_review_store_pairs`` and ``top_stpair`` (store and writer pairs in both lane orders)
   * - The pattern F F F F A leaves the add without a round slot and a random add and FMA mix runs at 0.75 operations per cycle.
     - high
     - Add results wait up to four cycles in a holding line, and an add books the first free slot in that window.
     - ``top_mul_throughput`` (F F F F A and a random add and FMA mix through the real pipes), ``ctrl_tput_ffffa`` and ``ctrl_tput_mix`` (modelled pipes)
   * - A status write issued into an empty CB and then flushed would hold issue forever.
     - high
     - The hold is derived from the CB contents, so the flush releases it.
     - ``ctrl_review_status_flush`` (flush of an issued status write, then more operations, under the cycle watchdog)
   * - A borrowed multiplier pass that booked no slot leaves the array together with a decimal64 FMA.
     - high
     - Every borrowed pass books the multiplier exit cycle.
     - ``ctrl_review_borrow`` (borrowed passes against modelled multiply streams), ``top_elem_random`` (elementary operations among decimal64 and decimal128 multiplies), and the vdf_mul assertion that a product and a borrowed pass never leave together
   * - A 34-digit ln 10 constant leaves decimal128 exp near the overflow threshold hundreds of ulps off.
     - high
     - Decimal128 range reduction uses constants of about 41 digits.
     - ``top_elem_d128_overflow`` (decimal128 exp near its overflow threshold with 34-digit arguments, and 10^x with 34-digit fractions) and ``make accuracy``
   * - ln and log10 lose the digits of the leading zeros of the result near 1, up to 10^12 ulp for ln(0.9999999999999999).
     - high
     - Arguments near 1 take a separate path.
     - ``top_elem_near1`` (ln and log10 of 1 + 10^-k and 1 - 10^-k for every k up to the precision) and ``make accuracy``
   * - A decimal128 elementary iteration of about 40 digits does not fit one cycle, giving about 107 cycles for exp.
     - medium
     - W and E are kept in redundant forms, and the antilogarithm digit only selects one of ten rows loaded a step ahead. ``make synth-vdf_elem_iter`` on commit eb29ae7 gives vdf_elem_iter alone a worst setup slack of +476 ps at the slow corner, into the W register, so every path meets the cycle. The whole unit is timed by ``make synth``.
     - ``top_elem_latency`` (worst decimal128 cycles in vdf_elem against 100) and ``make synth`` (slack of u_elem)
   * - Remainder with distant exponents needs about 12,300 quotient digits against the 44-cycle figure.
     - decision
     - The figure holds for remainders with at most p integer-quotient digits, and the known-issues list records the miss.
     - ``top_div_latency`` (remainder at the largest exponent difference of each format, and a flush of a long remainder)
   * - A borrowed pass booked only by its exit cycle enters the array in the same cycle as the second pass of a decimal128 multiply.
     - high
     - The reservation table books array input cycles too, two for a decimal128 multiply, and both borrowed passes and multiplies check them.
     - ``ctrl_review_borrow`` (borrowed pass against the second pass of a decimal128 multiply, one array input per cycle asserted)
   * - A decimal128 add issued one cycle before a decimal64 add arrives at the holding line in the same cycle, so one result is lost and commit hangs.
     - high
     - Issue books the vdf_add arrival cycle and holds an add whose arrival cycle is taken.
     - ``ctrl_review_add_arrival`` (the directed pair); ``top_random`` (mixed formats)
   * - With the LSQ full, a younger operation reading r5 is accepted while the older load of r5 is refused, and reads the old r5.
     - high
     - The interface manual requires the core to offer the younger lane only when the older lane is ready, and a top-level assertion checks it.
     - ``ctrl_review_lsq_full`` and ``top_lsqorder`` (full-LSQ dispatch order)
   * - Decimal64 exp, ln and 10^x issued among a decimal64 FMA stream wait for their borrowed passes behind the booked array cycles, and their result waits behind the round slots booked after ``o_req``. With decimal128 multiplies placed just before each borrow request and just before ``o_req``, exp and 10^x take 55 cycles in vdf_elem and ln and log10 60, against 48.
     - high
     - vdf_issue books every pass cycle that the function and format can use when the elementary operation issues, and vdf_elem announces its request ``ELEM_LEAD`` cycles ahead (14 at the time, 20 since the binary64 conversions), so that the round pair is booked beyond the reach of every other booking. Passes and the announced result never wait.
     - ``top_elem_worst`` (placed multiplies and adds swept over every alignment, 55 and 60 cycles before the fix, 39 and 43 after the fix and the repeated antilogarithm step), ``top_elem_contention``, ``ctrl_elem_booking``, and the bound assertions of vdf_elem and vdf_top
   * - The carry-save E step sums six digit vectors per position (up to 50), and one transfer of the tens would leave a position value up to 14, outside one BCD digit and one carry bit.
     - medium
     - The RTL folds the tens of each column into the next position and then splits that sum (0 to 14) again into a digit and a carry bit, so the stored form holds. The manual states both folds.
     - ``unit_elem``, ``top_elem_random`` and ``make accuracy``
   * - A borrow request granted in the cycle of a flush that covers the elementary operation would send a stale pass whose product a younger operation takes as its own.
     - medium
     - A grant in a flush cycle is not taken, so no pass leaves and the marker line is cleared. The array slot that vdf_issue booked for it stays unused. The manual states this.
     - ``top_elem_flush_sweep`` (a flush in every cycle of an elementary operation, then more operations) and ``unit_elem``
   * - With the staging mask removed, an operation for a pipe left out of a build would issue to a pipe that never completes it.
     - medium
     - Every build contains every pipe. ``rtl/vdf_top.f`` is the one shipped file list and vdf_top instantiates all five pipes.
     - ``make lint`` and ``make elab`` on ``rtl/vdf_top.f``, ``top_illegal``
   * - The antilogarithm error budget still gives 1e-6 for table rounding and truncation of the E multiples, while decimal128 now loses up to 3 units of 10^-44 per step.
     - low
     - The manual gives 2e-6. The total stays well inside the faithful bound.
     - ``make accuracy``
   * - The coefficient of vdf_unpack is the OR of a lane register and a converter register, and a stale converter value after reset would corrupt the first decimal64 operation.
     - low
     - The converter register loads zero for every lane that decodes its own coefficient in each cycle the lanes load, so no stale value reaches the OR. An assertion checks that the two never overlap.
     - ``unit_unpack``, ``top_reset1`` (an access in the first cycle after a one-cycle reset)
   * - The manual states that the new W, E and logarithm steps fit the cycle without giving a synthesis figure for them.
     - medium
     - The figures of ``make synth-vdf_elem_iter`` are given above, and ``make synth`` gives the slack of the whole unit (*Vilaine-DFPU*, *Measured results*, *Synthesis*).
     - ``make synth``
   * - The first logarithm selection rounds -W/(1 + W/100), which gives -10 for W[2] in [10.497, 10.5], outside the digit set.
     - low
     - The generated c1 table keeps W[2] below 10.0 (c1 = 1 for m in [1.0, 1.1)), where the selection gives at most 9. The manual states the bound.
     - ``unit_elem`` and ``make accuracy``
   * - An announced pair searched among three candidates, but a divider booking made by the announcement cycle ended at entry 14 and exit 16 (entry 20 and exit 22 since the binary64 conversions), so the second and third candidates were never used and their logic could not be covered.
     - low
     - The announced pair is booked one cycle beyond the farthest divider booking (15 cycles ahead at the time, 21 since the binary64 conversions), with an assertion that it is free, and the manual gives the argument.
     - ``top_elem_worst``, ``ctrl_elem_booking`` and ``make formal`` (the vdf_issue proofs with the announcement in their environment)
   * - The late-path wait of an elementary result was given as 15 and 14 cycles in one manual and 16 and 15 in the other, and the late-path cases were not named.
     - low
     - The bound is given once, as 15 and 14 cycles at the time and 21 and 20 since the binary64 conversions, and the interface manual names the special arguments and decimal128 exp below 10^-20.
     - ``top_elem_specials`` and ``top_late_pair``
   * - A flush that covers the elementary operation between its announcement and its request, or in the cycle before the announcement, had no stated outcome for the booked pair or the announcement register, nor did a release and a new booking in one cycle.
     - low
     - The manual states that a covering flush from the announcement to the grant releases the pair, that the flush clears the announcement and request registers, and that a booking made in the release cycle never takes the released pair.
     - ``top_elem_flush_sweep`` (a flush in every cycle of an elementary operation) and the slot assertions of vdf_reserve
   * - A decimal128 BID operation with three sources spends three cycles in issue, and booking from its first issue cycle would reach entry 15, the announced pair.
     - low
     - Bookings are made in the last issue cycle, which the manual states, so issue bookings reached at most entry 13 and exit 16 (entry 18 and exit 22 since the binary64 conversions).
     - ``ctrl_bid128`` and ``top_elem_worst``
   * - ``o_announce`` carries no format, while the announced exit depends on the round latency of the format.
     - low
     - ``o_req_d128`` holds the operation's format from ``i_valid`` on, and the manual says that vdf_issue reads it with the announcement.
     - ``top_elem_worst`` (both formats)
   * - The sequencing table gave the first-factor product as the last product of ln, while the k ln10 products come later.
     - low
     - The table gives the first-factor product and the last product separately.
     - ``top_elem_latency``
   * - The youngest older load was found by comparing the tag of the issuing operation with the tag of every LSQ entry, in the issue cycle, between the ports of vdf_lsq. The layout of vdf_lsq missed setup at the slow corner by 8 ps on that path.
     - medium
     - Each IQ entry carries the set of LSQ loads older than its operation, captured at dispatch and masked with the loads still held, so the lookup compares no tags. vdf_lsq, and vdf_retire for the CB, pick the one candidate that no younger entry of the same register hides, decided from registers alone, so the path holds one register compare and the multiplexer.
     - ``make synth-vdf_lsq``, ``make pnr-vdf_lsq`` and ``make pnr-vdf_retire_glue`` (setup and hold met at both corners), ``ctrl_cb_lookup``, ``top_cb_lookup``, ``top_regpress``, ``ctrl_lsq_realloc``, ``ctrl_lsq_pair``, ``ctrl_lsq_wrap``, ``ctrl_lsq_flush``, ``ctrl_lsq_reset`` and ``top_lsq_lookup``, and the older-load assertions of vdf_issue
   * - A load committed in lane 0 beside a writer of the same register in lane 1, and kept in its entry behind a store that waits for the load-store unit, would still be taken as the producer of a reader dispatched in that cycle if the lookup kept every occupied entry.
     - low
     - The lookup masks the set with ``o_loads``, which holds uncommitted loads only, and the manual says so.
     - the reference-model checks of the top-level tests with store backpressure (``top_lsqorder``, ``top_stress``). ``ctrl_lsq_held`` places readers of the committed load behind the held store, with and without the writer beside it.
   * - The head copy loaded from the next IQ entry could keep the bit of a load freed in the previous cycle and take the younger load given that entry as its producer.
     - low
     - Every write into a set, the head copy included, is masked with ``i_lsq_loads`` of the cycle, and the manual says so.
     - ``ctrl_lsq_realloc`` and the assertion of vdf_issue that a bit outlives its load by one cycle at most
   * - The manual stated the clear of bits 127:64 of a 64-bit load only for the load-data bypass.
     - low
     - The manual states that the LSQ writes the data of a 64-bit load with zeros in bits 127:64 and that a 64-bit store leaves with zeros there.
     - ``top_lsq_lookup`` (64- and 128-bit loads) and the assertion of vdf_lsq on the data of a 64-bit store
   * - A constant for every source exponent of the binary64 conversions (2,046 binary and about 710 decimal exponents, about 36 digits each) needs about 400 kbits against the 24 kbits of the requirements.
     - high
     - The exponent is split. A coarse part indexes 65 constants (binary64 to decimal64) or 49 constants (decimal64 to binary64), and the fine part is applied exactly, as a binary shift of the significand ahead of the shared BID decoder or as a digit shift of the coefficient. The product takes three 34-by-17-digit passes.
     - ``make bin-search`` (every coarse and fine exponent of both directions, and the table bits), ``top_bin_exponents`` (every binary exponent and every decimal exponent through the RTL), ``make accuracy`` and ``make synth-vdf_bin``
   * - Decimal64 3E-324 under roundTiesToEven is 0.607 times 2^-1074 and must give 0x0000000000000001. With the subnormal unit at the least significant bit of N and the fraction folded into sticky, N is 0 and the result is +0, and 8E-324 gives 0x1 instead of 0x2.
     - high
     - N always has at least 56 significant bits, and vdf_round chooses the rounding position after it has found the leading one of N, taking the round bit and sticky from the bits below that position.
     - ``top_bin_subnormal`` (at and between the binary64 subnormal values, in every direction), ``top_bin_directed`` and ``unit_round``
   * - A decimal128 BID add entering vdf_round in cycle t encodes in t+1 and t+2, and a binary64 result entering in t+1 that converted N before rounding would use the encoder in the same cycles although their entry and exit cycles differ.
     - high
     - A binary64 result uses the encoder in the same stages, relative to its entry, as a decimal128 BID result and rounds and packs in a fourth stage, so the entry booking alone keeps the encoder free.
     - ``top_bin_encoder`` (binary64 results one cycle after decimal128 BID results and after decimal128 to-integer conversions, both checked), ``unit_round`` and the encoder assertions of vdf_round
   * - The bit length of N depends on the value and not only on the exponent and coefficient length (c = 1000 and c = 9999 at q = 0 give N of different lengths for one scale, and a 16-digit coefficient at q = -323 gives a subnormal or a normal result).
     - high
     - As for the subnormal case, the leading one of the converted N sets the exponent and the rounding position.
     - ``top_bin_length`` (every coefficient length and the normal and subnormal boundary) and ``unit_round``
   * - An inexact effective subtraction always raises a false datapath check. In decimal64 1234567890123456 - 0.001 the subtrahend goes wholly into sticky, and with sticky set the adder, like the FMA path of vdf_mul, leaves out the +1 of the ten's complement, so the record is 123456789012345599 with residue 2. A prediction of r(a) - r(b) plus the dropped digits gives 3. Ordinary data then traps with cause 8, and because the error repeats on every execution, the core's retry never ends.
     - high
     - The prediction follows the arithmetic that the datapath does, including the carry-in that it leaves out when sticky is set. A false alarm counts as much as a missed error.
     - ``top_residue_subtract``, and every top-level test and ``make accuracy``, which fail on cause 8 without an injected fault
   * - A flip in a vdf_mul register that holds one operand's data after its residue was taken changes the result by a multiple of the other operand's data, and that change is 0 modulo 9 for about one product in nine. In decimal64 3 x 6, bit 3 of the multiplier digit 6 flips to give 14, which selects no multiple, so the product is 0. r(0) = 0 and r(3) r(6) = 18 is 0 modulo 9, so the wrong result commits. The multiplier digits, the stored multiples and the decimal128 hold registers are all of this kind.
     - high
     - These registers are checked on their own where they are used, by parity per digit or by their residue against that of their source, and a BCD digit above 9 in a checked register is an error.
     - the fault campaign tests ``top_fault_mul`` and ``top_fault_pass`` (every bit of the multiplier digits, the stored multiples and the decimal128 hold registers, with operands that are multiples of 9), and ``top_fault_directed``
   * - A carry that the datapath drops as impossible can cancel a flip. Decimal128 (10^34 - 1) squared has nines in digits 35 to 67. A flip of a weight-1 bit in the high sum register adds 10^35 and overflows the high adder, whose carry is discarded, so the error is 10^35 - 10^68, which is 0 modulo 9. The product comes out as 8 x 10^34 + 1, about 10^33 times too small, and passes the check.
     - medium
     - Every carry or digit that the checked path drops because fault-free operation cannot produce it is an error. These are the top carry of the high adder, the top bit of a carry-save sum, and the digits cut at the first-pass merge and at the 51-digit pass product.
     - ``top_fault_mul`` with all-nines coefficients in both formats, and ``top_fault_directed``
   * - A flip inside the comparison of minimum and maximum picks the wrong operand silently. In decimal64 max(5, 3), a flip of bit 2 of the lowest digit of the difference register turns 5 into 1, the carry-out disappears and the record takes 3. The prediction, the residue of the selected operand, follows the same wrong choice.
     - medium
     - The subtraction of compare, minimum and maximum is checked as a subtraction before its sign is used.
     - ``top_fault_add`` over minimum, maximum and compare, and ``top_fault_directed``
   * - A wrong reduction shift is silent, because it moves the coefficient and the exponent together. Decimal64 3333333333333333 x 1500000000000000 is 4999999999999999500000000000000. A flip in the leading-digit register of the FMA reduction (31 becoming 63) keeps 4999 with sticky at exponent +27, and the prediction less the dropped digits matches r(4999). The result 4999E+27 commits instead of 5000000000000000E+15.
     - medium
     - vdf_round flags a checked record whose sticky bit is set but whose coefficient has fewer than p+1 digits.
     - ``top_fault_mul`` over the reduction registers, and ``top_fault_directed``

The review of residue checking also found that the fault campaign had neither a size nor a time limit, while CI is aimed at half an hour. The campaign in CI flips every checked register bit at least once, on fixed seeds and with operands drawn for the weak cases above, and must finish within 3 minutes on 2 cores.
