Coverage
========

We measure coverage in Verilator, because the simulator of the test suite counts no lines or
branches. Each distinct testbench and define set of the test lists is one Verilator model, built
with line and user coverage. ``make coverage`` builds the models named in
``dv/coverage_models.txt``, runs every test of ``dv/**/*.tests`` that uses one of them with its own
seed and plusargs, and merges the coverage data of the tests that pass. The same run checks the test
plan's cover points, which are covergroups in ``dv/cover/`` bound into the units.

Running it
----------

``make coverage`` is the CI target. ``make coverage-all`` builds and runs every model of the test
lists instead, the four-node fabrics and the full-size node included, and ``T=regex`` restricts
either one to the tests whose names match. ``COVERAGE_BUILDS`` models (half of ``JOBS`` by default) are
built at once, because Verilator's front end runs on one processor, and each model's tests start as
soon as it is built. The C++ compilers of every build and
the tests share one make job server of ``JOBS`` jobs, so the whole run never keeps more than
``JOBS`` processes busy. Each model is built afresh in ``build/coverage/models/`` and each test
runs in ``build/coverage/tests/<test-name>/``. The figures are written to
``build/coverage/report.txt``, and ``build/coverage/<build>_annotated/`` holds the RTL sources with
the count of every point.

The target prints one ``PASS`` or ``FAIL`` line per model build, test, figure and cover point and
ends with ``N passed, N failed``. The target fails when a figure is below 90%, a cover point has
no hit, a covergroup instance is never sampled, a test fails, crashes or runs past
``TEST_TIMEOUT``, its model does not build, a data file is missing, an exclusion's text is not
found or one of its points is reached, a line of the model list names no model, a tool cannot be
started, or a line of Verilator's coverage output cannot be read. A cover point listed in
``dv/coverage_not_hit.txt`` with its reason is reported as ``NOT HIT`` instead, and fails the run
once a test reaches it, so the list cannot outlive its reason. A test named under "Failing
tests" in the known-issues list is reported as ``KNOWN`` and does not fail the run, as in
``make test``, but its data is not merged.

Tests whose list line has ``init=random:MODULE`` start from zeros here, because Verilator can only
randomize the start state of every variable at once, the testbench's included. Their seed still
drives the testbench.

Build time
----------

Nearly all of the time goes into compiling the C++ that Verilator writes. Verilator flattens the
design and writes the code of ``lbs_top`` once for every node instance, so the four-node
``tb_lbs_fabric`` comes to 264 MB of C++ in 393 files, with four identical copies of each
``lbs_top`` file, and takes far longer to build than the units it contains. The CI set therefore
has each unit testbench in one default and one minimal configuration, the small testbenches of the
shared modules, and the single node of ``tb_lbs_top`` for the lines of ``lbs_top`` itself.

We measured the compilers on single files of the models:

==========================================  ============================  =======================
File                                        Compiler and options          Processor time
==========================================  ============================  =======================
``lbs_top`` part, 11 MB                     GCC 12, ``-O0``               476 s (elapsed, loaded)
The same                                    GCC 12, ``-O1``               590 s (elapsed, loaded)
The same                                    Clang 14, ``-O0``             10.7 s
The same                                    Clang 14, ``-O1``             over 14 min (elapsed)
``lbs_top`` part, 2.4 MB                    GCC 12, ``-O0``               21.3 s
The same                                    Clang 14, ``-O0``             5.9 s
Initial blocks of ``tb_lbs_fab``, 3.1 MB    Clang 14, ``-O0``             227 s, 0.5 GB
The same                                    GCC 12, ``-O0``               20.6 s, 0.7 GB
==========================================  ============================  =======================

The last two rows are the testbench itself. Verilator inlines every task of a testbench into its
initial blocks and writes each of those as one C++ coroutine, which in ``tb_lbs_fab`` has about
42,000 lines, and Clang is slow on large coroutines where GCC is not. Verilator cannot keep these
tasks apart, because they use the testbench's own variables. ``scripts/coverage_cxx.py`` is given
to Verilator's make rules as the compiler launcher (``OBJCACHE``). It passes the files that define a
coroutine to GCC (``COVERAGE_CORO_CXX``) and the others to the compiler of ``COVERAGE_CXX``, which is
Clang where one is installed. Both compilers use the same C++ library and coroutine frame layout,
and every test of the models built this way passes. The model code is compiled at ``-O0``
(``COVERAGE_OPT``) and Verilator's run-time library at ``-O1``,
compiled once per compiler setting and copied into every model. The launcher appends the processor
time of each file to ``compile_times.txt`` in the model's folder.

With the launcher, ``tb_lbs_fab`` took 236 s of processor time to compile, of which 48 s went into
the run-time library and 31 s into the two coroutine files. With the run-time library reused it
took 179 s. No file of it took more than 21 s, and its 61 files under 4 s each took 108 s together,
so most of what is left is the start-up cost of many small files. A model of a shared module takes
about 40 s to compile for that reason alone. Verilator's ``--output-groups 8`` joins small files
into larger ones in ``tb_lbs_top`` but leaves those of the unit models apart, and we have not
measured what it saves.

In the four-node ``tb_lbs_fabric`` a group holds the testbench's coroutine files together with
parts of ``lbs_top``, and Clang took that group as one file. It had used 6.6 GB and 100 s of
processor time when we stopped it. The launcher therefore splits a group that includes a coroutine
file in two, compiles the coroutine files with GCC and the rest with the compiler of
``COVERAGE_CXX``, and joins the two objects with ``ld -r``. That group then took 170 s of processor
time.

Shipped builds
--------------

The tests run reduced configurations, so each figure is for a reduced form of a shipped build. A
test counts toward the minimal build when its configuration is one of the minimal ones (its name
ends in ``_MIN``), and toward the default build otherwise. Tests of the shared modules in
``rtl/common/`` take no configuration and count toward both.

In ``make coverage`` the default build is run as ``LBS_CFG_N4`` and the minimal build as
``LBS_CFG_N4_MIN``, with three exceptions. The register unit's minimal test and one model of the BvN
table check run ``LBS_CFG_MIN``. The selector and check testbenches of the BvN mode run most of
their tests at full size (``LBS_CFG_DEFAULT``), because their reference sequences are the model's
tables at N = 32 and *T*\ :sub:`b` = 65,536, and those tests count toward the default build.
``make coverage-all`` adds the tests at ``LBS_CFG_N8``, ``LBS_CFG_DEFAULT`` and ``LBS_CFG_PNR``, which
count toward the default build.

==============  ==========================================  ======================================
Shipped build   Configurations in ``make coverage``         Difference from the shipped build
==============  ==========================================  ======================================
Default         ``LBS_CFG_N4``, ``LBS_CFG_DEFAULT`` in the  N = 4, smaller buffers and frames,
                BvN selector and check tests                except in the BvN unit tests
Minimal         ``LBS_CFG_N4_MIN``, ``LBS_CFG_MIN``         N = 4, smaller buffers and frames,
                                                            except in the register unit test and
                                                            one BvN check model
==============  ==========================================  ======================================

The minimal build has no test of its own for the selector, so its lines of ``lbs_bvn_sel`` and the
fetch and queue modules come from the schedule unit with the real selector
(``sched_bvn_sel_min``) and from ``tb_lbs_top``.

Five scenarios of the four-node fabric are in ``make coverage``. Three are in BvN mode: the switch
between the two BvN banks (``top_bvn_rebank``), a peer that dies (``top_bvn_peer_dies``) and a node
that loses the marker and rejoins (``top_bvn_lock_short``). Two are in CIOQ mode: ``CIOQ_CTRL.EN``
set while long cells are queued (``top_cioq_enable``), and the run from frame to CIOQ, BvN, CIOQ and
frame tables again (``top_cioq_switches``). They are the only tests that reach six of the BvN cover
points and the two turn-on points of the CIOQ mode. A line of ``dv/coverage_models.txt`` can end in ``tests=REGEX``, which keeps only the
model's tests whose names match, and the ``tb_lbs_fabric`` line runs these five, because the
model's other 68 tests at ``LBS_CFG_N4`` would take far longer than their share of the run. Verilator reads the schedule files of ``tb_lbs_fabric`` into fixed arrays, because it loads no
dynamic array with ``$readmemh``, and the probe that flips table-RAM bits is not bound there (see
`Tests not run`_).

A point is a line or branch of the RTL source, so its count adds up over every instance and
parameter set that contains it. A line in a node of a four-node fabric and the same line in a unit
testbench are one point. Verilator's line points are statement blocks, so a block of several lines
is one point. Only the code that some model of the run elaborates has points, so a branch of a
``generate`` block that no configuration of the run selects is in neither count.

The unit tests of ``dv/unit/*_cover.tests`` run the error, flush and reset cases of the fabric
side, the intermediate store, the output side, the VOQ, the packer and the scheduler in the minimal
build as well, and ``fabric_marker_twice`` moves the receive marker a second time while the node is
syncing, which is the one way from syncing back to unlocked.

Results
-------

The CIOQ tests have not yet run in the whole target, so the figures of both builds below do not
include them. Each new model ran in ``make coverage`` restricted by ``T`` to its CIOQ tests, with
``JOBS=2`` (for the fabric ``make coverage T='^top_cioq_(enable|switches)$$' JOBS=2``), on a machine shared with other jobs at load averages of 19 to 32 on eight cores. The
tests of the joined schedulers, the scheduler's cases at N = 4 and N = 8, and ``top_cioq_enable``
and ``top_cioq_switches`` all passed. Three of these runs were stopped after their tests had passed
and before their report, so the figures below were merged from the tests' data files by the rules
of the target's report.

Over the scheduler's tests, the lines and branches of the five ``lbs_cioq_*`` modules come to the
figures below. They count every instance and parameter set as one point,
as the figures above do.

.. list-table::
   :header-rows: 1
   :widths: 12 48 20 20

   * - Build
     - Tests merged
     - Lines
     - Branches
   * - Default
     - the six joined-scheduler tests and the scheduler's cases at N = 4 and N = 8
     - 95.1% (136/143)
     - 97.2% (212/218)
   * - Minimal
     - the scheduler's two cases at ``LBS_CFG_N4_MIN``
     - 95.1% (136/143)
     - 95.9% (209/218)

The lines left are the bodies of the functions that compute the signature masks of
``lbs_cioq_sched`` and the share table of ``lbs_cioq_round``, which run only at elaboration. In the
default build the branches left are one in the signature mask function, two in the function that
codes the missed list (``lbs_cioq_agree``, lines 110 and 111), the held-round count at its limit
(line 555) and a count of 256 cells or more at a capture (``lbs_cioq_sched``, line 399). The two
cases at N = 4 also leave a voter's own list of 63, the way from holding back to waiting
and the clear of a count whose capture was applied twice (``lbs_cioq_agree``, lines 379 and 551,
``lbs_cioq_counts``, line 159) in the minimal build. None of them is excluded.

With the BvN mode, ``make coverage`` ran to its end in ``.ci/run`` on a clean clone of commit
9429916 on eight cores: 30 models built and 283 tests ran, all but one passed and were merged, both
builds met the 90% target, and 90 of the 99 cover points were hit, the other nine being those listed
as not hit (406 passed, 1 failed). The one failure was ``fabric_slip_min``, on a check of its own
testbench that saw a second-stage cell moved by the injected slip in the cycle after it. The
first-stage check already allowed for that, and the second-stage check now does as well, after which
the test passes in both simulators. The two builds of ``tb_lbs_csr`` took Verilator about 28 minutes
each to translate, which set the length of the run.

Verilator copies every task and function into each of its call sites. The register checks of
``tb_lbs_csr`` are called from tasks that the main block calls more than once, so its model held 627
copies of the APB transfer, 306 of the read model and 10,224 of the field helper, and the front end
spent nearly all of its time on them. The transfer and the read model now run in one process of
the testbench, which leaves one copy of each and 769 of the field helper. The front end of the
default build then takes 55 s of processor time, where before it had used 28.8 minutes and was
still running when it was stopped. The unit's tests pass as before in both simulators.

.. list-table::
   :header-rows: 1
   :widths: 12 48 20 20

   * - Build
     - Tests merged
     - Lines
     - Branches
   * - Default
     - the units at ``LBS_CFG_N4``, the BvN units at ``LBS_CFG_DEFAULT`` and ``LBS_CFG_N4``,
       ``tb_lbs_csr``, ``tb_lbs_top`` and the shared modules
     - 99.5% (762/766)
     - 98.1% (1150/1172)
   * - Minimal
     - the units at ``LBS_CFG_N4_MIN``, the BvN check at ``LBS_CFG_MIN``, ``tb_lbs_csr`` at
       ``LBS_CFG_MIN``, ``tb_lbs_top`` and the shared modules
     - 97.6% (730/748)
     - 94.4% (1065/1128)

In the BvN units every line is reached in both builds except line 213 of ``lbs_bvn_check``. The
branches left open are in ``lbs_bvn_sel`` (lines 65, 66, 335, 339 and 470, and in the minimal build
also 406, 408 and 468), in ``lbs_bvn_sel_fetch`` (line 166, minimal build) and in
``lbs_fab_rx_sig`` (lines 75 and 104, minimal build). ``lbs_sched_tbl``, ``lbs_sched_tbl_ram``,
``lbs_fab_rx_peer`` and the selector's queue have every line and branch reached. None of these
points is excluded.

The figures of release 1.0 follow. ``make coverage`` ran to its end in the CI run of commit a6d31ad (``.ci/run`` on a clean clone,
eight cores): 23 models built, their 226 tests passed and were merged, both builds met the 90%
target and all 60 cover points were hit (313 passed, 0 failed). The mutants ran beside it.

.. list-table::
   :header-rows: 1
   :widths: 12 48 20 20

   * - Build
     - Tests merged
     - Lines
     - Branches
   * - Default
     - 169: the units at ``LBS_CFG_N4``, ``tb_lbs_top`` and the shared modules
     - 99.5% (586/589)
     - 97.9% (912/932)
   * - Minimal
     - 64: the units at ``LBS_CFG_N4_MIN``, the register unit at ``LBS_CFG_MIN``,
       ``tb_lbs_top`` and the shared modules
     - 97.0% (554/571)
     - 93.8% (833/888)

The run of commit 3e988d6 had 99.6% and 97.9% in the default build and 97.1% and 93.6% in the
minimal one, and took 14.2 minutes of wall time and 51 minutes of processor time on eight cores.
An earlier run on a machine shared with other jobs at load averages of 80 to 150 took 57.8 minutes
for 167 tests. Its largest process used 3.2 GB, and the sum over the run's processes, sampled every
5 s, reached 5.2 GB.

The lines and branches that no test reaches in the CI run are these, as
``build/coverage/<build>_annotated/`` shows them:

* Both builds: in ``lbs_reset_ctrl``, a new request while the reset is being released (lines 71 to
  73), in ``lbs_voq_cbuf``, the choice between two available banks with neither preferred (line
  113), in ``lbs_mid``, a write that is out of range or late (line 197) and the replacement of a
  doomed entry of another match slot (lines 210 and 211), and the free-space property at the end
  of ``lbs_egress`` (lines 802 to 810), whose local variables the coverage tool counts as lines.
* Minimal build only: the isolation step of ``lbs_reset_ctrl`` (lines 50 to 60), the truncation gap
  of ``lbs_voq`` (lines 440 to 443), a tail of 128 bytes or more in ``lbs_reasm`` (lines 309 to
  311), the corrected link of the egress reader (``lbs_egress_read``, which needs SECDED and so
  cannot happen in this build), the sweep clear of the egress context table (``lbs_egress``, lines
  480 to 482 and 509 to 511), and in the packer the base taken from RAM, the repair and replay
  after a lost end and the flush in ``lbs_pack``, ``lbs_pack_ctl`` and ``lbs_pack_data``.

Both builds are above the target, so these were left open. None of them is excluded.

Exclusions
----------

Points are left out only where no test can reach them in a correct design. Each exclusion is a line
of ``dv/coverage_exclusions.txt``, which gives the files, the source text that marks the lines and
the reason. Text that is no longer found in the RTL fails the run, so an exclusion cannot outlive
its code, and so does an excluded point that a test reaches.

The counts are the points left out in the run of ``make coverage`` above. A point is counted
once per instance and parameter set that contains it.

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
   * - ``rtl/common/lbs_ram_1p.sv:34``, ``rtl/common/lbs_ram_1r1w.sv:33``
     - 96
     - 90
     - Feeds the localparams Kind and MacroDepth, so it runs only at elaboration.
   * - ``rtl/common/lbs_ram_1p.sv:43``, ``rtl/common/lbs_ram_1r1w.sv:40``
     - 120
     - 114
     - Feeds the localparams Kind and MacroWidth, so it runs only at elaboration.
   * - ``rtl/common/lbs_ram_1p.sv:58``, ``rtl/common/lbs_ram_1r1w.sv:49``
     - 126
     - 120
     - Only called by best_macro, which runs at elaboration.
   * - ``rtl/common/lbs_ram_1p.sv:102``, ``rtl/common/lbs_ram_1r1w.sv:56``
     - 28
     - 26
     - Feeds the localparams Kind, Rows and Cols, so it runs only at elaboration.
   * - ``rtl/common/lbs_ram_1p.sv:107``, ``rtl/common/lbs_ram_1r1w.sv:61``
     - 112
     - 104
     - Computes the localparam Kind, so it runs only at elaboration.
   * - ``rtl/common/lbs_secded_dec.sv:18``
     - 132
     - 44
     - Computes the localparam Syndrome of each data bit, so it runs only at elaboration.
   * - ``rtl/common/lbs_secded_enc.sv:19``
     - 165
     - 55
     - Computes the localparam Mask of each check bit, so it runs only at elaboration.
   * - ``rtl/common/lbs_reset_ctrl.sv:80``
     - 1
     - 1
     - The state is a two-bit enum whose four values all have arms, and it is never assigned anything else.
   * - ``rtl/lbs_slot_timer.sv:412``
     - 2
     - 2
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

The hits below are summed over the 204 tests of the CI run of ``make coverage`` above. The refused
register write, the class selection and the straddling packet are reached by the single-node tests
of ``tb_lbs_top`` (``top_reg_tables`` reaches all five), and the table miss by the schedule unit's
tests.

=========================================  =========
Cover point                                Hits
=========================================  =========
``csr_events.write_refused``               399
``egress_events.overflow_drop``            540
``egress_events.egress_sec``               5
``egress_events.egress_ded``               1
``rx_events.crc_err_s1``                   2
``rx_events.crc_err_s2``                   2
``rx_events.stamp_err``                    398
``rx_events.dst_err``                      124
``rx_events.not_in_service``               56
``rx_events.epoch_err``                    2
``rx_events.peer_down``                    54
``rx_events.misalign``                     7
``peer_states.up_to_joining``              79
``peer_states.joining_to_up``              451
``peer_states.up_to_down``                 42
``peer_states.joining_to_down``            215
``peer_states.down_to_joining``            21
``tx_events.tx_fenced_drop``               87
``tx_events.cbuf_ded_drop``                5
``mid_events.conflict``                    275
``mid_events.mid_sec``                     114
``mid_events.mid_ded``                     126
``mid_events.mid_fenced_drop``             79
``mid_events.stale_drop``                  158
``mid_events.cut_through``                 504
``pack_events.drop_thresh``                3,705
``pack_events.drop_reserve``               2,675
``pack_events.oversize``                   1,486
``pack_events.malformed``                  440
``pack_events.cell_flushed``               7,319
``pack_events.pack_sec``                   72
``pack_events.pack_ded``                   84
``reasm_events.gap``                       666
``reasm_events.lost_cells``                666
``reasm_events.lost_pkts``                 444
``reasm_events.aborted``                   543
``reasm_events.purged``                    469
``reasm_events.ctx_sec``                   1
``reasm_events.ctx_ded``                   3
``purge_resume.source_purged``             132
``purge_resume.packet_start_after_purge``  132
``sched_events.table_miss``                125
``class_selection.strict_priority``        15,640
``class_selection.deficit_round_robin``    5,689
``class_selection.credit_reload``          5,748
``timer_events.drift``                     14
``timer_events.lock_lost``                 13
``node_states.unlocked_to_syncing``        220
``node_states.syncing_to_in_service``      124
``node_states.master_to_in_service``       96
``node_states.syncing_to_unlocked``        2
``node_states.in_service_to_unlocked``     20
``epoch_switch.straddling_packet``         399
``voq_events.cbuf_sec``                    3,667
``voq_events.cbuf_ded``                    1,000
``voq_events.link_sec``                    137
``voq_events.link_ded``                    24
``voq_events.free_sec``                    884
``voq_events.free_ded``                    504
``voq_events.leaked``                      528
=========================================  =========

``lbs_cov_top`` also watches the register writes whose access ends in the last cycle before the
register block's isolation. ``register_edge.command_taken``, ``register_edge.table_word_taken`` and
``register_edge.config_taken`` count a command pulse (``VOQ_FLUSH``, ``FENCE_SET`` or
``FENCE_CLEAR``), a table-window write and a change of ``CTRL.ENABLE`` that lbs_top takes in the
first isolated cycle. The tests ``top_preg_edge_*`` and ``top_preg_table_edge*`` of ``tb_lbs_top``
make these writes, and the table above was counted before they were added.

BvN cover points
~~~~~~~~~~~~~~~~

The cover points of the BvN mode sit in five more modules. ``lbs_cov_bvn_sel`` watches the select
stage of ``lbs_bvn_sel``: a use won by each of the 16 strata, a second use of one entry, a stratum
that loses a use while it holds more credit than one step adds (its credit carries over), a winner
whose credit equals that of a lower stratum (the tie rule), a restart with a checked plan, a restart
that cuts a frame short, an excluded slot, a fetch that the read port denies, and the next granted
fetch after it. ``lbs_cov_bvn_check`` takes the cause of every refused table as the check
finishes. ``lbs_cov_sched_bvn`` watches ``lbs_sched_tbl``: the bank picked at a frame start against
the one in force before (frame to BvN, BvN to frame, and BvN to the other BvN bank), a BvN entry
masked at its output because the output is down or joining or because the intermediate reports it
fenced, and the marker lock and the input role coming back while a BvN table is in force.
``lbs_cov_fab_rx_sig`` counts the start of a signature stop and a signature difference that is
counted against one peer while the node keeps running. ``lbs_cov_fab_rx_peer`` counts a joining
peer that had been heard and is then declared down by its liveness timeout.

The strata cover points need tables with weights from 1 to at least 32,768. The selector tests at
*T*\ :sub:`b` = 65,536 have most of them, the skewed table putting one entry of weight 32,768 in
stratum 15. The skewed table at *T*\ :sub:`b` = 32,768 (``bvn_sel_skewed_half``) puts its heaviest
entry of 16,384 in stratum 14. In ``bvn_sel_denied`` the testbench's read port denies every fifth
cycle in which no step is issued and no check runs, as the schedule table denies a fetch that meets
a frame lookup, and every pick still equals the model's.

The hits below are summed over the tests that passed in the run of ``make coverage`` described
under `Results`_. Nine points were not hit in that run. Six needed the four-node fabric, which
Verilator could not build then, stratum 14 needed a table with a weight from 16,384 to 32,767, and
the denied fetch and its retry needed a test that denies table reads. The second table gives their
hits in the later runs of ``make coverage`` restricted to the tests that reach them.

====================================  =========
Cover point                           Hits
====================================  =========
``table_refused.count``               22
``table_refused.length``              60
``table_refused.order``               5
``table_refused.ecc``                 12
``strata_used.stratum_0``             13,527
``strata_used.stratum_1``             26,153
``strata_used.stratum_2``             49,351
``strata_used.stratum_3``             101,005
``strata_used.stratum_4``             231,963
``strata_used.stratum_5``             471,704
``strata_used.stratum_6``             817,203
``strata_used.stratum_7``             954,645
``strata_used.stratum_8``             610,389
``strata_used.stratum_9``             660,261
``strata_used.stratum_10``            900,231
``strata_used.stratum_11``            423,037
``strata_used.stratum_12``            155,940
``strata_used.stratum_13``            225,717
``strata_used.stratum_14``            Not hit
``strata_used.stratum_15``            1,743,641
``selector_paths.second_use``         2,100,047
``selector_paths.credit_carry``       6,457,322
``selector_paths.tie``                1,491
``selector_paths.frame_restart``      239
``selector_paths.restart_after_cut``  60
``selector_paths.excluded_slot``      9,129
``selector_paths.fetch_denied``       Not hit
``selector_paths.fetch_retried``      Not hit
``joining_peer.timed_out``            7
``signature_events.stop``             1
``signature_events.one_peer``         101
``mode_switch.frame_to_bvn``          12
``mode_switch.bvn_to_frame``          6
``mode_switch.bvn_to_bvn``            Not hit
``bvn_masked.output_down``            Not hit
``bvn_masked.output_joining``         Not hit
``bvn_masked.fence_report``           Not hit
``bvn_recovery.relock``               Not hit
``bvn_recovery.rejoin``               Not hit
====================================  =========

=====================================  =========  =============================================
Cover point                            Hits       Test
=====================================  =========  =============================================
``strata_used.stratum_14``             113,224    ``bvn_sel_skewed_half``
``selector_paths.fetch_denied``        3,520      ``bvn_sel_denied``
``selector_paths.fetch_retried``       3,520      ``bvn_sel_denied``
``mode_switch.bvn_to_bvn``             3          ``top_bvn_rebank``
``bvn_masked.output_down``             468        ``top_bvn_peer_dies``
``bvn_masked.output_joining``          79         ``top_bvn_lock_short``
``bvn_masked.fence_report``            20         ``make coverage`` of commit 99f8c35
``bvn_recovery.relock``                1          ``top_bvn_lock_short``
``bvn_recovery.rejoin``                1          ``top_bvn_lock_short``
=====================================  =========  =============================================

``bvn_masked.fence_report`` was not hit in these runs, as it needs a BvN entry whose output and
intermediate are both up at the node while the intermediate's fence report already holds that
output down. The whole ``make coverage`` of commit 99f8c35, with the fabric's CIOQ tests added to
the four-node model, hit it 20 times, and it has left ``dv/coverage_not_hit.txt``. Which test
reached it was not looked up.

The four-node model took 10.0 minutes in the Verilator front end and 548 s of processor time
(9.3 minutes on two jobs) in the C++ compilers, on a machine at a load average of about 22 on eight
cores. Its tests then took 568 s (``top_bvn_rebank``), 773 s (``top_bvn_lock_short``) and 314 s
(``top_bvn_peer_dies``), two at a time. In the selector model ``bvn_sel_denied`` took 22 s and
``bvn_sel_skewed_half`` 112 s. The model starts first with the other top-level models, but its
build and its longest test together come to about 30 minutes at that load, so it sets the length of
``make coverage``. The whole target has not been run since these models and tests were added.

CIOQ cover points
~~~~~~~~~~~~~~~~~

The cover points of the CIOQ mode sit in ``lbs_cov_cioq_sched``, bound into ``lbs_cioq_sched``, and
in three of the modules above. ``lbs_cov_cioq_sched`` reads the agreement's voter state and decision
through the scheduler's instance of ``lbs_cioq_agree``. Its points are these:

* ``cioq_vetoes.one_row``, a decision that zeroes exactly one row, and ``cioq_vetoes.all_rows``, a
  decision in which a peer's list of 63 counts, so that every row is vetoed (see "CIOQ mode",
  "The agreement" in the specification).
* ``cioq_frames.clear``, the counts cleared at a frame start while some pair still requests,
  ``cioq_frames.excluded_slot``, a match slot left empty because its intermediate is excluded, and
  ``cioq_frames.excluded_rows``, a decision of a round with excluded nodes.
* ``cioq_states``, the voter state at the apply points: waiting to holding, holding to voter, and
  holding to waiting after a round that was not held. ``out_of_step`` is a voter that leaves by the
  signature rule, and ``rejoin_holding`` and ``rejoin_voter`` are the same node holding and then a
  voter again, with no reset or loss of service in between.

``lbs_cov_sched_bvn`` watches the bank picked at a frame start against the one in force before it,
and its ``cioq_switch`` points are the four switches into and out of a CIOQ bank. The BvN switches
no longer count a switch from or to a CIOQ bank. ``lbs_cov_slot_sel`` counts a CIOQ grant that
found no eligible class (``cioq_grants.no_cell``, the event of ``CNT_CIOQ_EMPTY_GRANT``), and
``lbs_cov_top`` counts ``CIOQ_CTRL.EN`` set while a long cell is open or queued
(``cioq_turn_on.drain_wait``) and the bit taking effect after such a wait
(``cioq_turn_on.active_after_drain``).

These points are covergroup bins like the others, not cover properties. The Verilator build of
``tb_lbs_fabric`` switches its assertions off with ``$assertoff`` (see `Tests not run`_), and a
small model showed that this switches off every cover property as well, so the points that only the
fabric reaches would never count there.

The CIOQ scheduler's own tests reach every point of ``lbs_cov_cioq_sched`` cheaply, so
``make coverage`` runs them in small models. The scheduler's unit testbench runs its two cases at
N = 4 in the default and the minimal build and ``cioq_sched_n8_frames`` and
``cioq_sched_n8_out_of_step`` at N = 8. The testbench of four joined schedulers runs its six tests
at N = 4, among them ``cioq_late_node_lost``, in which a late node loses a block while it holds and
so goes back to waiting. The scheduler is the same in both builds, and the N = 4 cases at
``LBS_CFG_N4_MIN`` give the minimal build its lines. A list of 63 that vetoes every row comes
from a peer whose list window began before it was in service, which every case has at its start,
so ``cioq_sched_list63`` at N = 32 is left to ``make coverage-all``.

The unit testbench finds the end of each vector file by the words that no line loaded, which read X
in the simulator of the test suite. Verilator has no X, so in its build every word is first set to
a pattern that no file holds.

The hits below are summed over the tests of the runs listed under `Results`_: the six tests of the
joined schedulers, the scheduler's cases at N = 4 in both builds and at N = 8, the CIOQ tests of
the schedule unit that were already in the run (``sched_cioq`` and ``sched_cioq_node3``), and
``top_cioq_enable`` and ``top_cioq_switches``. Every point was hit, so none is listed in
``dv/coverage_not_hit.txt``.

==========================================  =========  ==============================================
Cover point                                 Hits       Tests that reach it
==========================================  =========  ==============================================
``cioq_vetoes.one_row``                     135        all but ``cioq_sched_n8_out_of_step``
``cioq_vetoes.all_rows``                    81         every scheduler and fabric test
``cioq_frames.clear``                       160        every scheduler and fabric test
``cioq_frames.excluded_slot``               800        ``cioq_excluded``, ``cioq_sched_n8_frames``
``cioq_frames.excluded_rows``               691        ``cioq_excluded``, ``cioq_sched_n8_frames``
``cioq_states.waiting_to_holding``          43         every scheduler and fabric test
``cioq_states.holding_to_voter``            42         every scheduler and fabric test
``cioq_states.holding_to_waiting``          1          ``cioq_late_node_lost``
``cioq_states.out_of_step``                 4          ``cioq_split``, the out-of-step cases
``cioq_states.rejoin_holding``              4          ``cioq_split``, the out-of-step cases
``cioq_states.rejoin_voter``                4          ``cioq_split``, the out-of-step cases
``cioq_switch.frame_to_cioq``               10         ``sched_cioq*``, both fabric tests
``cioq_switch.cioq_to_frame``               6          ``sched_cioq*``, ``top_cioq_switches``
``cioq_switch.bvn_to_cioq``                 6          ``sched_cioq*``, ``top_cioq_switches``
``cioq_switch.cioq_to_bvn``                 6          ``sched_cioq*``, ``top_cioq_switches``
``cioq_grants.no_cell``                     1,697      ``sched_cioq*``, both fabric tests
``cioq_turn_on.drain_wait``                 16,298     ``top_cioq_enable``, ``top_cioq_switches``
``cioq_turn_on.active_after_drain``         8          ``top_cioq_enable``, ``top_cioq_switches``
==========================================  =========  ==============================================

The schedule unit's minimal test ``sched_cioq_min`` was not run here.

The four new models add about 270 s of processor time to ``make coverage``: the Verilator front
end took 1.5 to 3.2 s of each and the C++ compilers 58 to 70 s, most of it the start-up of small
files, and their 12 tests take under 3 s together. The two fabric tests add 186 s
(``top_cioq_enable``) and 267 s (``top_cioq_switches``) to the fabric model, whose build is
unchanged. That is about 12 minutes in all, and the fabric tests, which run beside the others,
lengthen the run by less than that.

Tests not run
-------------

``dv/coverage_not_run.txt`` lists the tests that Verilator cannot run, with the reason for each.
These are ``top_bvn_ram_sec`` and ``top_bvn_ram_ded``, which flip table-RAM bits through the probe
that is not bound in Verilator. In the Verilator build of ``tb_lbs_fabric`` the assertions are
switched off with ``$assertoff``. Verilator 5.052 writes one class for the four ``lbs_top`` nodes
and keeps the sampled values of their assertions for the first node only, so in the other nodes the
properties read stale values and fail as soon as traffic is delivered, and an ``$assertoff`` with a
scope switches off every copy. The same tests run with every assertion in ``make test``.

``make coverage`` runs 326 tests of 35 models and leaves out 240 tests, which ``make coverage-all``
runs: 68 tests of the four-node ``tb_lbs_fabric`` at ``LBS_CFG_N4`` and its other define sets (14
tests in three), ``tb_lbs_mixed`` (21), ``tb_lbs_harness`` (24), ``tb_lbs_fabric_hooks`` (6), the
unit tests at ``LBS_CFG_N8`` and ``LBS_CFG_DEFAULT`` and the other unit define sets (74, among them
the 11 CIOQ scheduler cases at N = 32 and six at N = 8), the further ``tb_lbs_top`` sets (14), and 19
further parameter sets of the shared modules. ``make coverage-all`` has not been run to its end.
