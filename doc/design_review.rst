Design review
=============

The architecture was reviewed before design work against the requirements alone, by working concrete cases through it. A second reading of the plan added three cases. Each row gives the failing case, its severity, the change made, and the test or run that covers it. Test names refer to ``dv/tests.txt``.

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
     - W and E are kept in redundant forms, and the antilogarithm digit only selects one of ten rows loaded a step ahead. ``make synth-vdf_elem_iter`` measures the E step at +610 ps, the antilogarithm W step at -18 ps and the logarithm W step at -45 ps between registers, so the iteration does not yet fit the cycle (see the known issues).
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
