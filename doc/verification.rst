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
       cycle after reset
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
runs are listed in ``dv/coverage/runs.txt``: every unit testbench, and
top-level tests at reduced table sizes (``JL_TB_HT_BUCKET_AW`` 5,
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

Verilator compiles the model in pieces (``--output-split``) with low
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
     - ``jl_cov_bf``: all eight entries of a bank occupied
   * - a group read answering two or more queries
     - ``jl_cov_bf``: read group at the RAM output
   * - answers arriving at a full reassembly window
     - ``jl_cov_bf``: window not ready with any answer valid
   * - both probe lanes granted in one cycle
     - ``jl_cov_prb`` on ``jl_prb_arb``
   * - relocation found at depth 1, 2 and 3
     - ``jl_cov_reloc`` on ``jl_upd_reloc``
   * - a saturated counter decremented
     - ``jl_cov_cnt`` on ``jl_upd_cnt``
   * - error kinds 1 to 5 reported to the log
     - ``jl_cov_log`` on ``jl_csr_log``

Results
~~~~~~~

The last ``make coverage`` run, with ``t_walk_rate``, ``t_insert_fail`` and
``t_eq4_bound`` run on the same build and merged after it, measured 1,376 of 1,382 lines
(99.6%) and 795 of 804 branches (98.9%). The target still fails. Besides
``t_kick_bound`` and ``t_eq4_bound`` (below), these cover points were never
hit: a full queue in any of the 32 banks, answers at a full reassembly
window, and reset with a port busy for every port except ``s_lkp``,
``m_rsp``, ``s_cmd`` and the AXI4-Lite read data. The builds took 1 to 9
minutes for the units and 21 minutes at the top level on a shared, heavily
loaded machine, and the whole target 29 minutes, well over the 10 minutes
that CI allows.

Not yet in place
----------------

``t_kick_bound`` and ``t_eq4_bound`` stop in Verilator early with a region
that does not converge (``DIDNOTCONVERGE``), so the coverage target fails
until that is understood. The top-level model is slow in Verilator, about 500 to 1,000
cycles a second, because the filter expander's candidate loop runs every
cycle as a rolled loop over wide vectors. At the small table sizes a
top-level test takes 40,000 to 130,000 cycles, but the full test list is
still too slow for CI and is not part of ``make coverage``. Formal proofs
are in ``formal/`` and cover a subset of units (formal/README.rst).
