Coverage
========

We measure coverage in Verilator, because the simulator of the test suite counts no lines or
branches. ``make coverage`` builds every testbench of the test lists in Verilator with line and user
coverage, runs every test of ``dv/**/*.tests`` with its own seed and plusargs, and merges the
coverage data of the tests that pass. The same run checks the test plan's cover points, which are
covergroups in ``dv/cover/`` bound into the units.

Running it
----------

``make coverage`` runs everything, and ``make coverage T=regex`` only the tests whose names match.
``JOBS`` sets how many tests run at once and ``COVERAGE_BUILD_JOBS`` (2 by default) how many
compilers each model build uses, with ``JOBS`` / ``COVERAGE_BUILD_JOBS`` models built at once. Each
distinct testbench and define set is built once, in ``build/coverage/models/``, and a model whose
command is unchanged and which is newer than every source is kept. Each test runs in
``build/coverage/tests/<test-name>/``. The figures are written to ``build/coverage/report.txt``, and
``build/coverage/<build>_annotated/`` holds the RTL sources with the count of every point.
``scripts/coverage.py --report-only`` redoes the figures from the data files of the last run, for
example after a change of the exclusions, and ``-m regex`` selects models by name.

The target prints one ``PASS`` or ``FAIL`` line per model build, test, figure and cover point and
ends with ``N passed, N failed``. It fails when a figure is below 90%, a cover point has no hit, a
test fails or its model does not build, a data file is missing, an excluded point is reached, or a
line of Verilator's coverage output cannot be read. A test named under "Failing tests" in the
known-issues list is reported as ``KNOWN`` and does not fail the run, as in ``make test``, but its
data is not merged.

Tests whose list line has ``init=random:MODULE`` start from zeros here, because Verilator can only
randomize the start state of every variable at once, the testbench's included. Their seed still
drives the testbench.

Shipped builds
--------------

The tests run reduced configurations, so each figure is for a reduced form of a shipped build. A
test counts toward the minimal build when its configuration is one of the minimal ones (its name
ends in ``_MIN``), and toward the default build otherwise. Tests of the shared modules in
``rtl/common/`` take no configuration and count toward both.

==============  ======================================  ======================================
Shipped build   Configurations run                      Difference from the shipped build
==============  ======================================  ======================================
Default         ``LBS_CFG_N4``, ``LBS_CFG_N8``,         N = 4 or 8, smaller buffers and frames,
                ``LBS_CFG_DEFAULT``                     except in ``tb_lbs_mixed``
Minimal         ``LBS_CFG_N4_MIN``, ``LBS_CFG_MIN``     N = 4, smaller buffers and frames,
                                                        except in the register unit tests
==============  ======================================  ======================================

A point is a line or branch of the RTL source, so its count adds up over every instance and
parameter set that contains it. A line in a node of a four-node fabric and the same line in a unit
testbench are one point. Verilator's line points are statement blocks, so a block of several lines
is one point.

Results
-------

``make coverage`` has not yet been run to its end. The machine it was developed on was shared
with other runs (load averages of 30 to 140 on 8 cores), and the builds of the top-level models took
most of the time. The figures below therefore come from the models that were built, each run with
the target's own script (``-m`` to select it) and merged with ``--report-only``. They are figures of
those tests only, not of the whole suite.

=========  =============================================  ===============  ===============  ======
Build      Tests merged                                   Lines            Branches         Target
=========  =============================================  ===============  ===============  ======
Default    19 of ``tb_lbs_fabric`` (N = 4), 4 register    95.5% (470/492)  93.5% (714/764)  met
           unit tests, 2 CRC unit tests
Minimal    ``top_n4_min``, ``csr_all_min``, 2 CRC unit    92.7% (443/478)  87.1% (639/734)  missed
           tests
=========  =============================================  ===============  ===============  ======

The three tests of ``tb_lbs_fabric`` listed as failing in the known-issues list
(``top_lock_loss_short``, ``top_lock_loss_long``, ``top_slot_slip``) fail in Verilator with the
same messages and are not merged. The minimal figure rests on one top-level test and one register
test, and the other unit tests of the minimal configuration, which were not built in time, are what
it lacks.

Run time. A build of ``tb_lbs_fabric`` took 15 minutes of processor time (compiled with ``-O1``,
three compilers), because Verilator generates the code of ``lbs_top`` once for every node instance
of the fabric, and ``tb_lbs_top`` produces about a third as much code. A top-level test then takes 12
to 60 seconds. The suite has 51 models, six of them with at least one ``lbs_top``, so the whole
target needs well over the 10 minutes on 8 idle cores that CI allows it. We have not measured the
whole run.

Exclusions
----------

Points are left out only where no test can reach them in a correct design. Each exclusion is a line
of ``dv/coverage_exclusions.txt``, which gives the files, the source text that marks the lines and
the reason. Text that is no longer found in the RTL fails the run, so an exclusion cannot outlive
its code, and so does an excluded point that a test reaches.

The counts are the points left out in the runs above.

.. list-table::
   :header-rows: 1
   :widths: 40 10 10 40

   * - Where
     - Default
     - Minimal
     - Reason
   * - ``rtl/common/lbs_crc32.sv:23``
     - 6
     - 6
     - Only called by data_mask and constant_term, which run at elaboration.
   * - ``rtl/common/lbs_crc32.sv:30``
     - 18
     - 18
     - Computes the localparam Mask of each CRC bit, so it runs only at elaboration.
   * - ``rtl/common/lbs_crc32.sv:46``
     - 12
     - 12
     - Computes the localparam Constant, so it runs only at elaboration.
   * - ``rtl/common/lbs_crc32.sv:56``
     - 18
     - 18
     - Computes the localparam Fanin, so it runs only at elaboration.
   * - ``rtl/common/lbs_crc32.sv:74``
     - 12
     - 12
     - Computes the localparams InW and OutW of each stage, so it runs only at elaboration.
   * - ``rtl/common/lbs_ram_1p.sv:33``, ``rtl/common/lbs_ram_1r1w.sv:29``
     - 50
     - 46
     - Feeds the localparams Kind and MacroDepth, so it runs only at elaboration.
   * - ``rtl/common/lbs_ram_1p.sv:42``, ``rtl/common/lbs_ram_1r1w.sv:37``
     - 48
     - 45
     - Feeds the localparams Kind and MacroWidth, so it runs only at elaboration.
   * - ``rtl/common/lbs_ram_1p.sv:57``, ``rtl/common/lbs_ram_1r1w.sv:46``
     - 60
     - 56
     - Only called by best_macro, which runs at elaboration.
   * - ``rtl/common/lbs_ram_1p.sv:101``, ``rtl/common/lbs_ram_1r1w.sv:54``
     - 12
     - 11
     - Feeds the localparams Kind, Rows and Cols, so it runs only at elaboration.
   * - ``rtl/common/lbs_ram_1p.sv:106``, ``rtl/common/lbs_ram_1r1w.sv:59``
     - 48
     - 44
     - Computes the localparam Kind, so it runs only at elaboration.
   * - ``rtl/common/lbs_secded_dec.sv:18``
     - 40
     - 0
     - Computes the localparam Syndrome of each data bit, so it runs only at elaboration.
   * - ``rtl/common/lbs_secded_enc.sv:19``
     - 50
     - 0
     - Computes the localparam Mask of each check bit, so it runs only at elaboration.
   * - ``rtl/common/lbs_reset_ctrl.sv:80``
     - 1
     - 1
     - The state is a two-bit enum whose four values all have arms, and it is never assigned anything else.
   * - ``rtl/lbs_slot_timer.sv:304``
     - 1
     - 1
     - The node state is a two-bit enum with three values, each with its own arm, and the state register is only ever loaded from those values.

Cover points
------------

Each cover point is a covergroup bin in one of the modules of ``dv/cover/``, bound into the unit
that produces the event, so the unit tests and the top-level tests both count. Verilator returns 0
from ``get_coverage()``, so the hits are read from the coverage data files. The error counters are
watched at the event outputs of the units, the node state at ``lbs_slot_timer``'s time base and the
peer states at ``lbs_fab_rx``'s outputs. The class selection and the cut-through read signals
inside ``lbs_slot_sel`` and ``lbs_mid`` by name, and the epoch straddle watches the second-stage
cells into reassembly. A straddling packet is a cell that continues a packet (``starts_pkt``
clear), follows the previous cell of its flow in sequence, and was matched in the epoch in force
while that previous cell was matched before it.

Every covergroup takes its values through ``sample()``. When a covergroup sampled the module's
signals itself, Verilator 5.052 had every instance read the signals of the first instance, so a
four-node fabric counted node 0 four times.

The hits below are summed over the runs above. The runs of ``tb_lbs_fabric`` were built before
the covergroups took their values through ``sample()``, so their hits are those of node 0, counted
once per node (four times). A bin with no hit there may have been reached at another node.

==========================================  =======
Cover point                                 Hits
==========================================  =======
``csr_events.write_refused``                135
``egress_events.overflow_drop``             0
``egress_events.egress_sec``                0
``egress_events.egress_ded``                0
``rx_events.crc_err_s1``                    0
``rx_events.crc_err_s2``                    0
``rx_events.stamp_err``                     0
``rx_events.dst_err``                       0
``rx_events.not_in_service``                0
``rx_events.epoch_err``                     0
``rx_events.peer_down``                     12
``rx_events.misalign``                      0
``peer_states.up_to_joining``               8
``peer_states.joining_to_up``               108
``peer_states.up_to_down``                  8
``peer_states.joining_to_down``             88
``peer_states.down_to_joining``             8
``tx_events.tx_fenced_drop``                20
``tx_events.cbuf_ded_drop``                 0
``mid_events.conflict``                     0
``mid_events.mid_sec``                      0
``mid_events.mid_ded``                      0
``mid_events.mid_fenced_drop``              16
``mid_events.stale_drop``                   0
``mid_events.cut_through``                  18280
``pack_events.drop_thresh``                 0
``pack_events.drop_reserve``                0
``pack_events.oversize``                    0
``pack_events.malformed``                   0
``pack_events.cell_flushed``                488
``pack_events.pack_sec``                    0
``pack_events.pack_ded``                    0
``reasm_events.gap``                        40
``reasm_events.lost_cells``                 40
``reasm_events.lost_pkts``                  24
``reasm_events.aborted``                    0
``reasm_events.purged``                     52
``reasm_events.ctx_sec``                    0
``reasm_events.ctx_ded``                    0
``purge_resume.source_purged``              332
``purge_resume.packet_start_after_purge``   316
``sched_events.table_miss``                 0
``class_selection.strict_priority``         4504
``class_selection.deficit_round_robin``     4616
``class_selection.credit_reload``           370536
``timer_events.drift``                      4
``timer_events.lock_lost``                  0
``node_states.unlocked_to_syncing``         84
``node_states.syncing_to_in_service``       4
``node_states.master_to_in_service``        80
``node_states.syncing_to_unlocked``         0
``node_states.in_service_to_unlocked``      4
``epoch_switch.straddling_packet``          52
``voq_events.cbuf_sec``                     0
``voq_events.cbuf_ded``                     0
``voq_events.link_sec``                     0
``voq_events.link_ded``                     0
``voq_events.free_sec``                     0
``voq_events.free_ded``                     0
``voq_events.leaked``                       0
==========================================  =======

Tests not run
-------------

Verilator built and ran every test it was given. ``dv/coverage_not_run.txt`` lists the tests that
it cannot run, and it is empty. The models that were not built in time (``tb_lbs_fabric`` at N = 8,
``tb_lbs_mixed``, ``tb_lbs_top``, the harness and hook testbenches, and the unit testbenches other
than the CRC and register ones) are not measured.
