Verification plan
=================

The block is verified against one transaction-level reference model, written
from interface.rst without reading the RTL. Every top-level test runs the
real ``jl_top`` with all bound checkers (``rtl/jl_sva.f``) in the simulator,
on a fixed seed, and ends with ``TEST PASSED`` only when every check held.
The hardest units also have testbenches of their own, each with its own
behavioural model.

Environment
-----------

.. list-table::
   :header-rows: 1

   * - part
     - file
     - job
   * - harness
     - ``dv/tb/jl_tb_top.sv``
     - clock, reset, the DUT, test dispatch by ``+TEST``, two watchdogs (a
       lookup unanswered for 50,000 cycles, a command without status for
       400,000 cycles)
   * - reference model
     - ``dv/tb/jl_tb_pkg.sv``
     - a binary trie per family with a version history of the route table
   * - route generator
     - ``dv/tb/jl_tb_pkg.sv``
     - lengths drawn from a histogram in ``dv/tests/cases/``, new prefixes
       nested under existing shorter ones
   * - scoreboard
     - ``dv/tb/jl_tb_pkg.sv``
     - every tag exactly once and in request order; every answer equal to the
       model's answer under some table version current between the lookup's
       acceptance and its response
   * - lookup source and sink
     - ``dv/tb/jl_tb_top.sv``
     - full rate, random gaps, full-rate bursts with quiet stretches
       (``+BURST_ON``, ``+BURST_OFF`` in cycles) or one fixed request
       repeated; random response backpressure
   * - control-plane host
     - ``dv/tb/jl_tb_top.sv``
     - AXI4-Lite accesses, commands and statuses
   * - counter memory
     - ``dv/tb/jl_tb_axi_mem.sv``
     - sparse 256-bit AXI4 memory with random latency and stalls, a fixed
       100-cycle mode, error injection by address or count, protocol checks
   * - formats and backdoor
     - ``dv/tb/jl_tb_fmt_pkg.sv``, ``dv/tb/jl_tb_backdoor.sv``
     - H3, SECDED, markers and entry encoders from interface.rst; RAM access
       for the table builder and for error injection

A lookup may overlap a command, so its allowed answers are those of every
table version from the last status seen before its acceptance to the last
command accepted before its response. An error response is accepted only in
tests that inject uncorrectable errors, and there only where the test
allows it (the whole test, or the /16s whose index entries it broke).

Tests
-----

``make test`` runs every unit testbench and every line of
``dv/tests/testlist.txt`` and ``dv/tests/testlist_perf.txt``. ``make perf``
runs the full-size performance list ``dv/tests/testlist_perf_full.txt``,
which takes hours in simulation and is not part of CI. A test named in
``dv/tests/known_issues.txt`` still runs and reports, but does not fail CI.

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - unit/idx
     - index lookups during walks of every kind, /0 walks at one entry a
       cycle, held cycles, ECC correction and records
   * - unit/bf
     - exact positive vectors and kinds in order, coalescing of same-word
       queries, engine writes under load, parity positives, throughput
   * - unit/prb
     - longest-first probing against a model, duplicate copies during moves,
       double-bit errors, engine preemption, credit returns
   * - unit/upd
     - statuses, relocations with every route always in one of its buckets,
       write order, fence, counter arithmetic, AXI rules, initialisation
   * - unit/rob, unit/csr
     - in-order release under backpressure; every register, the seed window,
       the error log, statistics, and the C header against the RTL map
   * - t_smoke
     - both families, short and long routes, /0, defaults, counter zeroing
   * - t_equal_low_bits
     - IPv4 and IPv6 routes with equal bits never match each other
   * - t_cmd_status
     - every malformed command, EXISTS, NOT_FOUND, modify, tags in order
   * - t_churn_long, t_churn_mixed
     - random inserts, deletes and modifies under full-rate lookups with
       backpressure, every answer checked
   * - t_cross_cmd
     - design review R1: insert a longer route then delete a shorter one on
       one /16 under lookups to it
   * - t_zero_route
     - a /0 route inserted, modified and deleted under traffic (65,536
       index rewrites each way), one family per line of the test list
   * - t_walk_rate
     - lookups per cycle while a walk runs with every lookup on the index
       RAM that the walk needs, against 0.93
   * - t_short_nested
     - nested short routes in random orders, covering routes including /0
       and none, one round (family) per line of the test list
   * - t_cnt_error
     - counter memory errors on reads and writes of inserts and deletes
   * - t_reset
     - reset in mid-traffic with a command, counter transactions and a
       register access in flight, and an access on every port in the first
       cycle after reset. Over five rounds, reset falls with each valid of
       ``m_sts``, the AXI4-Lite channels and the ``m_axi`` channels high at
       the edge before it (the status port and the register bus held in the
       first round, the counter memory stalled or free in the others)
   * - t_bank_burst
     - for each filter bank in turn, back-to-back lookups whose /24 and /32
       queries all go to that bank, so its queue fills and the reassembly
       window fills behind it; every answer checked
   * - t_random_init
     - churn started from random register and RAM contents
   * - t_regs
     - reset values, access types, statistics after known traffic, interrupt
   * - t_invariants
     - every installed long route has its count, filter bits and mask bit,
       and every filter bit with a nonzero counter is set
   * - t_fmt_check
     - the testbench's H3 and SECDED agree with the block
   * - t_perf_lookup
     - lookup rate, probes per matching lookup and latency at full load
   * - t_perf_update
     - lookup rate at full load against 0.93 while the command queue is
       never empty: long inserts, short inserts, deletes and modifies whose
       index ranges are rewritten, with 70% of lookups under the routes of
       the latest commands. It prints the engine's busy share (cycles from a
       command's acceptance to its status) and the held cycles (0x128)
   * - t_latency
     - unloaded latency of single lookups with no probe and with one, two
       and three probes, the longer lengths made filter-positive through the
       backdoor, against the figures of the Performance section; the
       statistics must count the expected probes
   * - t_follower
     - one address looked up every cycle while inserts, deletes and
       modifies of its covering routes and of neighbours at the same lengths
       land between consecutive lookups, first keeping the /16's mask and
       then changing it; the rate of that stream with no command, against
       0.99
   * - t_idx_repair
     - double-bit errors in index entries of /16s with short routes, long
       routes, both, and only a covering /8. The rewrite time against the
       bound of Index entry repair with no command running, then repairs
       while commands run, then count reads that fail by address (the entry
       stays bad and is retried) and a single failed read by count. Every
       rebuilt entry must equal the one the model implies. With commands
       running the specification gives no bound, and the test allows
       10,000 cycles for four entries
   * - t_insert_rate, t_insert_fail
     - inserts per cycle with a 100-cycle memory, load at the first failed
       insert
   * - t_kick_bound
     - an insert that hits its relocation bound leaves every bucket unchanged
   * - t_ecc_double, t_parity, t_saturation
     - uncorrectable and corrected errors, filter parity repair, saturated
       counters followed by deletes
   * - t_eq4_bound
     - lookups positive at every length, alone and filling every slot, within
       1,024 cycles

Run time
--------

Simulation time follows the number of lookups in flight, at roughly two
milliseconds of one core per lookup, while idle cycles cost little. The
long tests therefore offer their lookups in full-rate bursts with quiet
stretches between them (``+BURST_ON`` and ``+BURST_OFF`` in the test list):
256 cycles in every 1,024 for the /0, nested short, invariant and churn
tests. Walks and commands still meet
back-to-back lookups inside every burst. The /0 and nested short tests also
run one family or one round per line of the test list, so that the runner
starts them side by side, and they run at reduced hash-table and filter
sizes. The index keeps its 65,536 entries per family at every size, so each
/0 command still makes 65,536 rewrites.

Performance workload
--------------------

The performance targets use the route length histogram in
``dv/tests/cases/route_lengths.txt``: 70% IPv4 routes, mostly /24 with
/16 to /23 behind it, and 30% IPv6 routes, mostly /48, /32 and /44. A full
table is 524,288 generated routes offered to the hash table through the
testbench's table builder, with every placeable route kept and the load
printed. Lookups go 85% to addresses under installed routes.

Coverage
--------

``make coverage`` measures line and branch coverage of ``rtl/`` in
Verilator, with assertions on and every bound checker in the build. The
runs are listed in ``dv/coverage/runs.txt``: every unit testbench but
``unit/idx``, and top-level tests at reduced table sizes (``JL_TB_HT_BUCKET_AW`` 5,
``JL_TB_BF_WORD_AW`` 5). The sizes change only the depth of the RAMs and the
width of their addresses, so the lines and branches are those of the full
block. Each file list, and each set of ``+define+`` values at the top level,
is built once, and the tests of that build are chosen by plusargs. The
counts of all runs are merged, and the figures cover the design files
``rtl/*.v`` only. The checkers in ``rtl/sva/`` and the testbench are not
instrumented.

``scripts/coverage.py`` fails the target when a build or a run fails, when
lines or branches are below 90%, or when a cover point was never hit. Lines
and branches that are left out are listed in ``dv/coverage/exclusions.txt``,
each with its reason, and an entry that matches nothing is an error too.
The report is ``build/coverage/report.txt``, with the source annotated with
counts in ``build/coverage/annotated/``.

The index unit testbench is left out because it passes an empty queue
literal (``{}``) as a task argument, which Verilator 5.052 does not
support. ``jl_idx`` and ``jl_idx_lane`` are then measured by the top-level
runs only.

The testbench's RAM backdoor (``dv/tb/jl_tb_backdoor.sv``) serves every
access in one process woken by an event. In Verilator each such handshake
is another pass of the scheduler within the same time step, so a table
cleared or built in zero time (``t_kick_bound``, ``t_eq4_bound``) ran past
the convergence limit and stopped with ``DIDNOTCONVERGE``. In Verilator
the access task therefore calls the access function directly, and the
other simulator keeps the event.

The builds run side by side (``COVERAGE_BUILDS``, ``COVERAGE_JOBS``
compile jobs each), and the runs of a build start as soon as that build is
done (``COVERAGE_RUNS``). ``COVERAGE_PROCESSES`` caps the builds and runs
at once. Verilator compiles the model in pieces (``--output-split``) with low
optimisation. The testbench's main process is a single coroutine of about
20 MB of C++, which is compiled without optimisation by
``dv/coverage/verilated.mk``, since optimising it alone took longer than
the rest of the build.

Cover points
~~~~~~~~~~~~

The cover properties sit in bound modules ``rtl/sva/jl_cov_*.sv``, which
only the coverage build reads. Cover points inside a generate loop are
counted per instance (``--coverage-per-instance``), and the line and branch
counts of the instances of one module are added up.

.. list-table::
   :header-rows: 1

   * - cover point
     - module, signals
   * - status code 0 to 6 returned
     - ``jl_cov_top``: ``m_sts`` handshake and bits 19:16
   * - reset asserted with a port busy, for each of the 14 valid signals
     - ``jl_cov_top``: valid at the last edge before ``rst_n`` is seen low
   * - a walk takes a held cycle
     - ``jl_cov_top``: ``idx_req_hold_req`` with ``req_idx_rd_valid`` low
   * - bank queue full, for each of the 32 banks
     - ``jl_cov_bf``: all four entries of a bank occupied
   * - a word read for two or more queries
     - ``jl_cov_bf``: two or more entries of a bank marked read
   * - answers arriving at a full reassembly window
     - ``jl_cov_bf``: window not ready with any bank answer valid
   * - a lookup held because the window is full
     - ``jl_cov_bf``: buffer head valid with the window not ready
   * - two lookups released in one cycle
     - ``jl_cov_bf``: the pair release of ``jl_bf_reasm``
   * - a follower taken
     - ``jl_cov_bf``: a lookup marked as a follower taken by the window
   * - a replay pass
     - ``jl_cov_bf``: hashes of a further pass returned by ``jl_req``
   * - a spill, and a further pass taken
     - ``jl_cov_bf_issue`` on ``jl_bf_issue``: the last query of a lookup
       moved to the spill register, a continuation taken
   * - both probe lanes granted in one cycle
     - ``jl_cov_prb`` on ``jl_prb_arb``
   * - a retry loaded, a retry sent back through the pick, an ECC fall-back
     - ``jl_cov_prb_lane`` on ``jl_prb_lane``, per lane
   * - relocation found at depth 1, 2 and 3
     - ``jl_cov_reloc`` on ``jl_upd_reloc``
   * - a saturated counter decremented
     - ``jl_cov_cnt`` on ``jl_upd_cnt``
   * - error kinds 1 to 5 reported to the log
     - ``jl_cov_log`` on ``jl_csr_log``

Results
~~~~~~~

The last ``make coverage`` run, with at most three builds and runs at once
(``COVERAGE_PROCESSES=3``), measured 1,475 of 1,491 lines (98.9%) and 918
of 930 branches (98.7%), and every run passed, ``t_kick_bound`` and
``t_eq4_bound`` included. The target still fails on cover points. No bank
queue was ever full, in any of the 32 banks, and ``c_drop`` of the index
checker was not hit, with the index unit testbench left out. Every other
point was hit, among them reset with each of the 14 valids busy, answers at
a full reassembly window (1,710 cycles) and the new filter and probe
points. ``t_bank_burst`` gives each bank two queries per lookup and did not
fill a queue of four. That run used one /16 with several lookups per /24,
whose /24 queries share a read. The test now takes one address per /24
over six /16s, which was run only in the normal simulator, where a
temporary probe on the queues still saw no full queue. Whether a full queue
can be reached from the ports is open, and the points stay in the table
until that is shown either way.

The whole target took 21.5 minutes on 8 cores with a load average of 10
to 21 from other work. The top-level build took 15 minutes of that and is
the critical path, and the top-level runs took 24 to 370 seconds each
(``t_reset`` the longest). The CI budget is 10 minutes.

Formal proofs
-------------

``make formal`` proves properties of the small units at reduced sizes with
SymbiYosys: ordering, exclusive ownership, nothing lost or duplicated, and
bounded progress where a unit promises it. Each proof wraps its unit in a
harness that models its inputs within the unit's contract, and each
property is also a concurrent assertion in the unit's bound checker, so it
is checked at full size in every simulation. The proofs, their sizes and
what each leaves out are listed in ``formal/README.rst``.

All proofs are unbounded (PDR or k-induction) except the filter
reassembly, which is a bounded check of 12 cycles from reset that is not
shown to reach every state. The relocation engine's property that every
moved entry stays in one of its two buckets at every write is proved by
k-induction with helper invariants. A task that does not finish is a
failure, and the one slow cover task (an execution of the relocation
engine from reset) is left out of the full run by name with its reason.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 one-line faults, 15 in control logic
and 15 in the datapath, drawn at random from the unit files by
``scripts/mutants.py draw``. They are deliberate test bugs. ``make
mutants`` applies each fault to a copy of ``rtl/`` and runs the test named
in its row, which must then fail. Every named testbench is first run on
the unchanged RTL, because a kill by a test that fails anyway proves
nothing. A build error or a run out of time is no kill. A fault that no
test can see names a proof instead (``formal/<id>``), a miter of the unit
and its mutated copy proved equivalent from reset by k-induction
(``formal/mutants/README.rst``). At most two rows may be waived, each with
its reason in the table.

Before anything runs, ``scripts/mutants.py check`` compares each row's old
text with its line, and fails on a row whose text has moved or gone, so a
change elsewhere in a file cannot move a fault to another line unnoticed.
``check --fix-lines`` moves a row to its text when the text is found
exactly once elsewhere in the file. ``check --drop-gone`` drops the rows
whose text is gone, and ``draw --control N --datapath N`` then draws the
same number of new rows of each class, which need a test before the
target can pass.

The last full run took 9 minutes 16 seconds at ``JOBS=3`` on a shared
8-core machine and passed. Nineteen rows were killed by their unit testbenches, two of them (M013 and
M037) by the testbench's cycle watchdog. Nine were proved equivalent, and
two are waived (M001 and M027), which are argued in the table and in
``formal/mutants/README.rst`` but not proved. The M032 proof took
391 seconds and sets the length of the run, because it starts first and
every other row is done before it ends.

After that run a timing change moved the lines of M019, M032 and M039,
which ``check --fix-lines`` followed, and removed the line of M037. M040
was drawn in its place and is killed by the filter testbench. M019, M039
and M040 were run again on the changed RTL, but the whole target, and the
M032 proof in particular, was not.

Not yet in place
----------------

The full test list is too slow in Verilator for CI and is not part of
``make coverage``. Formal proofs cover a subset of units at reduced
sizes, and the reassembly proof is bounded (``formal/README.rst``).
