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
CI does not run it, because a whole run takes longer than the CI budget (see the known-issues
list). ``JOBS`` sets how many tests run
at once. ``COVERAGE_BUILD_JOBS`` (by default ``JOBS``) is the number of Verilator runs and C++
compilers at once, counted over every model, because the model builds share one make job server.
Half as many models as that are built at once, so one model can be verilated while another
compiles. Each distinct testbench and define set is one model, built once in
``build/coverage/models/``, and a model whose commands are unchanged and which is newer than every
file in Verilator's dependency list is kept. The unit models are built first and the top-level
models last. Each test runs in ``build/coverage/tests/<test-name>/`` as soon as its model is built.
The figures are written to ``build/coverage/report.txt``, and ``build/coverage/<build>_annotated/``
holds the RTL sources with the count of every point. ``scripts/coverage.py --report-only`` redoes
the figures from the data files of the last run, for example after a change of the exclusions, and
``-m regex`` selects models by name.

The target prints one ``PASS`` or ``FAIL`` line per model build, test, figure and cover point and
ends with ``N passed, N failed``. A build line gives the time spent verilating and compiling, and
the last lines the processor time of each phase. The target fails when a figure is below 90%, a
cover point has no hit, a test fails, crashes or runs past ``TEST_TIMEOUT``, its model does not
build, a data file is missing, an excluded point is reached, or a line of Verilator's coverage
output cannot be read. A test named under "Failing tests" in the known-issues list is reported as
``KNOWN`` and does not fail the run, as in ``make test``, but its data is not merged.

Tests whose list line has ``init=random:MODULE`` start from zeros here, because Verilator can only
randomize the start state of every variable at once, the testbench's included. Their seed still
drives the testbench.

Build time
----------

Nearly all of the time goes into compiling the C++ that Verilator writes. Verilator flattens the
design and writes the code of ``lbs_top`` once for every node instance, so the four-node
``tb_lbs_fabric`` comes to 264 MB of C++ in 393 files, with four identical copies of each
``lbs_top`` file. Verilating it took 138 s of processor time. We measured the compilers on single
files of that model:

================================  ==============================  ===========================
File                              Compiler and options            Time
================================  ==============================  ===========================
``lbs_top`` part, 11 MB           GCC 12, ``-O0``                 476 s (elapsed, loaded)
``lbs_top`` part, 11 MB           GCC 12, ``-O1``                 590 s (elapsed, loaded)
``lbs_top`` part, 11 MB           Clang 14, ``-O0``               10.7 s of processor time
``lbs_top`` part, 11 MB           Clang 14, ``-O1``               over 14 min (elapsed, loaded)
``lbs_top`` part, 2.4 MB          GCC 12, ``-O0``                 21.3 s of processor time
``lbs_top`` part, 2.4 MB          Clang 14, ``-O0``               5.9 s of processor time
================================  ==============================  ===========================

The target therefore compiles the models with Clang where it is installed (``COVERAGE_CXX``), with
the models' own code at ``-O0`` (``COVERAGE_OPT_FAST`` and ``COVERAGE_OPT_SLOW``) and Verilator's
run-time library at ``-O1``, compiled once per compiler setting and copied into every model. One
file of each model still takes much of its build: the root file that holds the event triggers,
whose largest function in ``tb_lbs_fab`` has about 42,000 lines.

With these settings the unit models of the output side, the packer and the intermediate store took
153, 293 and 259 s of processor time to build, almost all of it in the compiler, and their 46 tests
took 2 minutes together. The tests run in 1 to 36 s each at ``-O0``.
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

The unit tests of ``dv/unit/*_cover.tests`` run the error, flush and reset cases of the fabric
side, the intermediate store, the output side, the VOQ, the packer and the scheduler in the minimal
build as well, and ``fabric_marker_twice`` moves the receive marker a second time while the node is
syncing, which is the one way from syncing back to unlocked.

Results
-------

``make coverage`` has not yet run to its end. The machine it was developed on was shared with other
runs at load averages of 30 to 120 on 8 cores, where a unit model took 3 to 28 minutes to build, so
we built the models a few at a time with the target's own script (``-m`` to select them) and merged
the data with ``--report-only``. Eight of the 56 models were built: ``tb_lbs_fab``,
``tb_lbs_voq``, ``tb_lbs_output``, ``tb_lbs_pack`` and ``tb_lbs_mid`` in the default configuration
and ``tb_lbs_fab``, ``tb_lbs_output`` and ``tb_lbs_pack`` in the minimal one. Their 114 tests ran
and 111 passed. The figures are therefore those of the units these models contain (the fabric
side, VOQ, packer, intermediate store, reassembly and egress, with the shared modules), not of the
whole RTL. The register block, the schedule table, the slot selector and lbs_top were not measured.

=========  ===========================================  ================  ================  ============
Build      Tests merged                                 Lines             Branches          90% target
=========  ===========================================  ================  ================  ============
Default    84 unit tests of five units                  99.3% (415/418)   97.1% (746/768)   met on these
                                                                                            units only
Minimal    27 unit tests of the fabric side, output     95.4% (290/304)   92.1% (488/530)   met on these
           side and packer                                                                  units only
=========  ===========================================  ================  ================  ============

Three tests failed in that run and are not merged:

* ``fabric_marker`` failed in Verilator: after one move of the receive marker the node learned a
  wrong slot phase from one of its own second-stage cells, lost its lock twice and was declared
  down by every peer. Since the slot timer takes the relock phase only from status cells until
  the node's own last cells are back, ``fabric_marker``, ``fabric_marker_s4`` and
  ``fabric_marker_twice`` pass in Verilator (``make coverage T='^fabric_marker'``). Their coverage
  is not in the figures above.
* ``pack_min_tail_drop`` and ``pack_min_b2b`` checked that a cell reaches the VOQ 4 cycles after the
  beat that closed it, where the specification allows one cycle more for each cycle in which the
  packer stands still. Their check now follows the specification and both pass in the simulator.
  They were not run again in Verilator.

Until the reassembly cover module sampled its event covergroup, Verilator freed that covergroup
after construction and wrote its bins from freed memory. Every reassembly hit below comes from
models built after that fix, and the report now fails on a covergroup that is never sampled.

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
     - 2
     - 2
     - Only called by data_mask and constant_term, which run at elaboration.
   * - ``rtl/common/lbs_crc32.sv:30``
     - 6
     - 6
     - Computes the localparam Mask of each CRC bit, so it runs only at elaboration.
   * - ``rtl/common/lbs_crc32.sv:46``
     - 4
     - 4
     - Computes the localparam Constant, so it runs only at elaboration.
   * - ``rtl/common/lbs_crc32.sv:56``
     - 6
     - 6
     - Computes the localparam Fanin, so it runs only at elaboration.
   * - ``rtl/common/lbs_crc32.sv:74``
     - 4
     - 4
     - Computes the localparams InW and OutW of each stage, so it runs only at elaboration.
   * - ``rtl/common/lbs_ram_1p.sv:34``, ``rtl/common/lbs_ram_1r1w.sv:32``
     - 46
     - 24
     - Feeds the localparams Kind and MacroDepth, so it runs only at elaboration.
   * - ``rtl/common/lbs_ram_1p.sv:43``, ``rtl/common/lbs_ram_1r1w.sv:40``
     - 45
     - 18
     - Feeds the localparams Kind and MacroWidth, so it runs only at elaboration.
   * - ``rtl/common/lbs_ram_1p.sv:58``, ``rtl/common/lbs_ram_1r1w.sv:49``
     - 56
     - 24
     - Only called by best_macro, which runs at elaboration.
   * - ``rtl/common/lbs_ram_1p.sv:102``, ``rtl/common/lbs_ram_1r1w.sv:57``
     - 11
     - 6
     - Feeds the localparams Kind, Rows and Cols, so it runs only at elaboration.
   * - ``rtl/common/lbs_ram_1p.sv:107``, ``rtl/common/lbs_ram_1r1w.sv:62``
     - 44
     - 24
     - Computes the localparam Kind, so it runs only at elaboration.
   * - ``rtl/common/lbs_secded_dec.sv:18``
     - 44
     - 0
     - Computes the localparam Syndrome of each data bit, so it runs only at elaboration.
   * - ``rtl/common/lbs_secded_enc.sv:19``
     - 55
     - 0
     - Computes the localparam Mask of each check bit, so it runs only at elaboration.
   * - ``rtl/common/lbs_reset_ctrl.sv:80``
     - 0
     - 0
     - The state is a two-bit enum whose four values all have arms, and it is never assigned anything else.
   * - ``rtl/lbs_slot_timer.sv:391``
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

The hits below are summed over the tests of the runs above. A point marked "not run" is
in a unit whose models were not built: the register block (``csr_events``), the schedule table
(``sched_events``), the slot selector (``class_selection``) and lbs_top (``epoch_switch``).

=============================================  =========
Cover point                                    Hits
=============================================  =========
``csr_events.write_refused``                   not run
``egress_events.overflow_drop``                308
``egress_events.egress_sec``                   5
``egress_events.egress_ded``                   1
``rx_events.crc_err_s1``                       2
``rx_events.crc_err_s2``                       2
``rx_events.stamp_err``                        388
``rx_events.dst_err``                          117
``rx_events.not_in_service``                   35
``rx_events.epoch_err``                        2
``rx_events.peer_down``                        45
``rx_events.misalign``                         5
``peer_states.up_to_joining``                  20
``peer_states.joining_to_up``                  321
``peer_states.up_to_down``                     42
``peer_states.joining_to_down``                147
``peer_states.down_to_joining``                16
``tx_events.tx_fenced_drop``                   60
``tx_events.cbuf_ded_drop``                    5
``mid_events.conflict``                        177
``mid_events.mid_sec``                         114
``mid_events.mid_ded``                         126
``mid_events.mid_fenced_drop``                 38
``mid_events.stale_drop``                      88
``mid_events.cut_through``                     172
``pack_events.drop_thresh``                    441
``pack_events.drop_reserve``                   298
``pack_events.oversize``                       1163
``pack_events.malformed``                      372
``pack_events.cell_flushed``                   3420
``pack_events.pack_sec``                       72
``pack_events.pack_ded``                       84
``reasm_events.gap``                           477
``reasm_events.lost_cells``                    477
``reasm_events.lost_pkts``                     298
``reasm_events.aborted``                       220
``reasm_events.purged``                        317
``reasm_events.ctx_sec``                       1
``reasm_events.ctx_ded``                       3
``purge_resume.source_purged``                 132
``purge_resume.packet_start_after_purge``      132
``sched_events.table_miss``                    not run
``class_selection.strict_priority``            not run
``class_selection.deficit_round_robin``        not run
``class_selection.credit_reload``              not run
``timer_events.drift``                         8
``timer_events.lock_lost``                     4
``node_states.unlocked_to_syncing``            150
``node_states.syncing_to_in_service``          116
``node_states.master_to_in_service``           35
``node_states.syncing_to_unlocked``            1
``node_states.in_service_to_unlocked``         7
``epoch_switch.straddling_packet``             not run
``voq_events.cbuf_sec``                        3667
``voq_events.cbuf_ded``                        1000
``voq_events.link_sec``                        137
``voq_events.link_ded``                        24
``voq_events.free_sec``                        884
``voq_events.free_ded``                        504
``voq_events.leaked``                          528
=============================================  =========

Tests not run
-------------

``dv/coverage_not_run.txt`` lists the tests that Verilator cannot run, with the reason for each.
It is empty, because every test whose model was built ran. The 167 tests of the 48 models that
were not built (the other unit configurations, the shared modules, the register block, the
schedule unit and every top-level testbench) have not been run in Verilator.
