Implementation
==============

The block is synthesized and laid out with the OpenROAD flow scripts for ASAP7 at a period of 2,604 ps. ``make synth``, ``make pnr`` and ``make gate`` take the flow's Makefile and ASAP7 platform from the ``flow`` folder that ``FLOW_HOME`` names. Timing uses the Liberty files of the platform, and the netlist simulation uses its Verilog cell models.

Synthesis
---------

``make synth`` runs the flow's Yosys synthesis on each unit alone and on ``vdf_top`` with its units as black boxes, in parallel. Yosys is run with ``-noabc``, which leaves out the generic ABC pass inside its ``synth`` command. The flow's own ABC pass then maps the cells with its speed script, the 2,604 ps period and the slow (WC) libraries. ``syn/config.mk`` raises the flow's memory limit, because Yosys infers the constant tables of vdf_elem as read-only memories and maps them to logic.

The netlists are timed with OpenSTA on the RVT libraries at the slow (WC) and fast (BC) corners, before placement, with an ideal clock and no wire load. Each port has input and output delays of 30% of the period (5% as minimum). The slack of a unit alone is therefore pessimistic for inputs that come from registers of a neighbouring unit. The joined netlists of the whole block are timed as well, and the slack of a unit's endpoints in them ("in vdf_top") is the figure that counts.

Hierarchy
~~~~~~~~~

The hierarchical synthesis keeps each sub-module as a module of its own and shares no logic across its ports. A split unit pays for this in cells. vdf_elem_reduce costs vdf_elem 3,325 cells. The split of vdf_add cost 1,048 cells in the same way until vdf_add_special was cut down to pass only the invalid flag.

The figures of this tree differ from the previous whole-block run (commit b21b7ed with vdf_elem of commit 47c2d8a, 471,903 cells, +89 ps) as follows.

.. list-table::
   :header-rows: 1

   * - Change
     - Effect
   * - Helpers moved into the packages
     - vdf_div has a different but equivalent netlist, with 66 more cells and 63 ps less slack
   * - Older-load lookup
     - 764 fewer cells in vdf_lsq and 816 more in vdf_issue
   * - Split of vdf_elem
     - 3,325 more cells in vdf_elem
   * - Split of vdf_add
     - 570 fewer cells in vdf_add
   * - Binary64 conversions (from the release 1.0 figures, 477,085 cells, to 505,330)
     - vdf_bin added with 19,055 cells, 6,739 more cells in vdf_round for its binary64 stage, 1,531 more in vdf_unpack for the binary shift, and 920 more across the other units and the glue of vdf_top
   * - Residue checking (from 505,330 cells to 524,594)
     - 11,392 more cells in vdf_mul, 4,464 more in vdf_add, 723 more in vdf_round and 118 more in vdf_hold for the checks, 3,769 more in vdf_bin for the load enables of its datapath registers and the pass verdicts, 36 more in vdf_div, vdf_cvt and the glue of vdf_top for the wider record, and 1,238 fewer in vdf_elem, whose RTL gained one error bit

The microarchitecture manual gives the cells and area of vdf_elem by sub-module and table before its second area cut (commit 6460022, 119,221 cells) and after it (commit eb29ae7, 102,622 cells), in *vdf_elem*, *Cells and area*.

Partitions
----------

``make pnr`` lays out one partition per run, from the config and SDC of ``make synth``. A partition must stay under 40,000 cells. A larger unit is therefore laid out as its own sub-modules, cut where the ports of each are registered on one side. The remaining logic of the unit is cut out with Yosys's ``submod`` as ``<unit>_glue`` and laid out with ``make pnr-<unit>_glue``. ``vdf_glue`` is the logic of vdf_top between its units.

The default list of ``PNR_PARTITIONS`` is vdf_issue, vdf_add, vdf_hold, vdf_cvt, vdf_bin, vdf_round, vdf_lsq, vdf_div, vdf_unpack_convert, vdf_unpack_lane, vdf_unpack_glue, vdf_mul_subtree, vdf_mul_sum, vdf_mul_glue, vdf_regfile_slice, vdf_retire_glue, vdf_elem_iter, vdf_elem_prod, vdf_elem_log, vdf_elem_final, vdf_elem_glue and vdf_glue. The partitions that are whole units have the cells of the synthesis table (*Vilaine-DFPU*, *Measured results*, *Synthesis*). The others are given below from ``make synth-<partition>``.

.. list-table::
   :header-rows: 1

   * - Partition
     - Instances
     - Cells
     - Setup WC alone (ps)
     - Hold BC alone (ps)
   * - vdf_unpack_convert
     - 1
     - 25,023
     - 224
     - 48
   * - vdf_unpack_lane
     - 3
     - 8,695
     -
     -
   * - vdf_unpack_glue
     - 1
     - 2,353
     - 1,013
     - 50
   * - vdf_mul_subtree
     - 3
     - 18,613
     - 490
     - 122
   * - vdf_mul_sum
     - 1
     - 25,222
     - 1,160
     - 37
   * - vdf_mul_glue
     - 1
     - 26,032
     - 193
     - 37
   * - vdf_regfile_slice
     - 4
     - 13,587
     - 754
     - 64
   * - vdf_retire_glue
     - 1
     - 26,331
     - 496
     - 50
   * - vdf_elem_iter
     - 1
     - 31,794
     - 476
     - 59
   * - vdf_elem_prod
     - 1
     - 21,797
     - 493
     - 49
   * - vdf_elem_log
     - 1
     - 34,199
     - 253
     - 50
   * - vdf_elem_final
     - 1
     - 5,009
     - 144
     - 53
   * - vdf_elem_glue
     - 1
     - 9,715
     - 530
     - 47
   * - vdf_glue
     - 1
     - 822
     - 863
     - 267

vdf_unpack_convert and the five vdf_elem partitions were measured on commit eb29ae7, and vdf_retire_glue on commit d4a08e3. The binary64 conversions changed vdf_unpack_convert, vdf_unpack_lane, vdf_unpack_glue, vdf_mul_glue, vdf_elem_glue and vdf_glue, and these partitions have not been synthesized alone since, so their rows give the figures from before that change. Their layouts on this tree are given under *Vilaine-DFPU*, *Measured results*, *Layout*. The four instances of vdf_regfile_slice and the three of vdf_mul_subtree are one module each, laid out once.

Layout
------

``make pnr`` takes each partition of ``PNR_PARTITIONS`` through detailed routing and the flow's final report. It then times the routed netlist with the parasitics that the final report extracts, at each corner (``make pnr-timing-<partition>``), and prints the table of ``syn/pnr_summary.py``. The cells of a layout include the tap cells and the buffers of timing repair.

Glue dies
~~~~~~~~~

A glue partition has many ports and few cells, and its port bits, at about 7 pins per micron of edge, set the die size. vdf_glue and vdf_unpack_glue, with 1,855 and 2,371 port bits, have a fixed die of 100 um by 100 um. ``syn/config.mk`` gives vdf_mul_glue, with 3,333 port bits, a die of 140 um by 140 um, and vdf_elem_glue, with 1,949 port bits on 9,715 cells, a die of 80 um by 80 um. The port bits were counted before the binary64 conversions, which added ports to the glues, and the dies were kept.

Hold repair
~~~~~~~~~~~

``syn/cts_hold.tcl`` is loaded before CTS for each partition. It raises the limit of buffers that the hold repair after CTS may add from the flow's 20% of the instances to 60%.

vdf_mul_glue needs the higher limit. It registers about 1,600 of its port bits with no logic in front, and their hold is checked against an ideal launch clock and a capture clock that runs through five buffer levels. Its repair adds 9,883 buffers, and under the flow's limit it stopped at 6,150 buffers with 142 ps of hold violation left.

The partitions laid out before the limit was raised finished their repair under the flow's limit, because the flow stops with an error when the limit is reached. The raised limit therefore does not change their layouts. Those whose CTS logs were kept added at most 1,108 hold buffers.

Run times
~~~~~~~~~

The run times below are the wall-clock times of ``make pnr`` for the layouts of the layout table (*Vilaine-DFPU*, *Measured results*, *Layout*). The layouts made for the binary64 conversions ran three or four at a time, each on 2 cores of one machine, and the times of vdf_bin and vdf_round were not recorded.

.. list-table::
   :header-rows: 1

   * - Partition
     - Run time
   * - vdf_add
     - 36 minutes
   * - vdf_round
     - not recorded
   * - vdf_bin
     - not recorded
   * - vdf_mul_glue
     - 57 minutes, after a first run that the machine stopped at its memory limit in detailed routing
   * - vdf_hold
     - about 20 minutes
   * - vdf_cvt
     - 9 minutes
   * - vdf_unpack_lane
     - 15 minutes
   * - vdf_glue
     - 13 minutes
   * - vdf_issue
     - 37 minutes
   * - vdf_div
     - 89 minutes
   * - vdf_unpack_glue
     - 15 minutes
   * - vdf_elem_final
     - 25 minutes
   * - vdf_regfile_slice
     - 112 minutes
   * - vdf_elem_glue
     - 36 minutes
   * - vdf_elem_log
     - 2 hours 54 minutes
   * - vdf_mul_subtree
     - 64 minutes
   * - vdf_elem_prod
     - about 3 hours
   * - vdf_mul_sum
     - about 2 hours 40 minutes
   * - vdf_unpack_convert
     - 57 minutes
   * - vdf_elem_iter
     - 2 hours 6 minutes
   * - vdf_retire_glue
     - 2 hours 19 minutes
   * - vdf_lsq
     - about 3 hours

Netlist checks
--------------

The RTL can change after a partition is laid out. ``make netlist-check-<partition> GOLD_SYNTH=<folder>`` compares the netlist of ``make synth-<partition>`` on this tree with the one in the synthesis folder of the commit that was laid out. The two are first compared as text without comments, attributes and blank lines, and a match is reported as "same". When they differ, the check proves them equivalent with Yosys and ABC over the cell functions of the Liberty files, with the flops matched by register name, and reports "equivalent".

Synthesis numbers the registers of a glue partition or leaves some unnamed. ``NETLIST_MAP``, by default ``syn/netlist_map/<partition>.map``, renames the numbered registers and glue ports of the new netlist to those laid out. ``syn/glue_register_map.py`` pairs the registers of two glues by the wires they drive. vdf_mul_sum is checked with the map of six unnamed registers.

vdf_issue, vdf_elem_glue and vdf_mul_glue need no map against their layouts of commit abf2832, and the maps made for their release 1.0 layouts were removed. ``make netlist-check-<partition>`` with ``GOLD_SYNTH`` set to the ``pnr`` folder of those layouts, which holds the netlists they were laid out from, gives the same netlist for vdf_issue and vdf_elem_glue and an equivalent one for vdf_mul_glue, whose glue file lists two ports in the other order.

The glue step does not always write the same file for the same RTL. In five runs on one tree, the six unnamed output ports of vdf_elem_glue were numbered in three different ways. In three runs, vdf_mul_glue listed two of its ports (``pass_valid_r[0]_3_`` and ``bin_pass_valid_r[0]_3_``) in either order. A different port order is proved equivalent without a map. A vdf_elem_glue whose unnamed ports are numbered otherwise than in its layout fails the check, unless ``NETLIST_MAP`` gives port lines made for that glue file.

For the layouts before commit e8deb3c, the reference is the netlist of ``make synth-<partition>`` on commit e8deb3c, which is the same as theirs after dropping comments and attributes. For later layouts it is the layout's own synthesized netlist.

In release 1.0, vdf_div and vdf_add gave different netlists from their layouts, because the helpers moved into the packages and vdf_add was split. vdf_add has been laid out again for the binary64 conversions. vdf_add is equivalent only because vdf_add_special passes just the invalid flag. With more flags the hierarchical synthesis keeps 20 flag registers that the laid-out netlist removed as constant.

Source lookup paths
-------------------

The source lookups of vdf_lsq and vdf_retire run from port to port. In vdf_lsq the path runs from ``i_src_reg`` through the register match, the pick of the youngest match and the data multiplexer to ``o_lsq_sb``. In vdf_retire (partition vdf_retire_glue) it runs from ``i_src_reg`` through the register match of the 16 CB entries and the pick of the youngest writer to ``o_cb_sb``. The SDC of ``make synth`` leaves such a path 40% of the period. In the joined netlists of ``make synth`` both paths run from registers of vdf_issue back into vdf_issue.

Both picks are decided from registers alone (see *vdf_issue*, *Operand select* and *vdf_retire* in the microarchitecture manual). An entry is a candidate when no younger entry of the same register hides it, and the path from ``i_src_reg`` holds only one 5-bit compare, an AND and the data multiplexer. In ``make synth-vdf_lsq`` this gives +473 ps, and in ``make synth-vdf_retire_glue`` +496 ps. The layouts on commit d4a08e3 meet setup at the slow corner with +62 ps in vdf_lsq and +38 ps in vdf_retire_glue. The layouts before the change missed it by 1 ps on these paths (vdf_lsq on commit 043c967 and vdf_retire_glue on commit e8deb3c), and the first layout of vdf_lsq, with tag compares on the path, by 8 ps on commit 010bf5f.

Generated tables
----------------

The constant table modules ``vdf_elem_*_rom`` are generated by ``rtl/gen_vdf_elem_pkg.py`` and ``vdf_bin_b2d_rom`` and ``vdf_bin_d2b_rom`` by ``rtl/gen_vdf_bin_rom.py``, and both are committed with their generators. ``vdf_elem_pkg`` and ``vdf_bin_pkg`` are written by hand, and the generators read their widths and counts from them, the vdf_elem generator also checking its constants. The generators format their output with ``verible-verilog-format`` and stop when it is missing. ``make lint`` runs both into the build folder and fails unless their output matches the committed files byte for byte.
