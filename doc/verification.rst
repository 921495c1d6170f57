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
command accepted before its response. A lookup that answers with the default next hop may carry
the register value at its acceptance or any value written while it was in
flight, because the block reads the register when it forms the response. An error response is accepted only in
tests that inject uncorrectable errors, and there only where the test
allows it (the whole test, or the /16s whose index entries it broke).

Tests
-----

``make test`` runs every unit testbench and every line of
``dv/tests/testlist.txt`` and ``dv/tests/testlist_perf.txt``. ``make perf``
runs the full-size performance list ``dv/tests/testlist_perf_full.txt``,
which takes hours in simulation and is not part of CI.

A test line that fails against the current design is listed in
``dv/tests/known_issues.txt`` by its name and seed, followed by the reason
(``t_churn_long 6`` and then the reason, for the second line of
``t_churn_long``). A unit testbench has no seed and takes ``-`` in its place
(``unit/bf -``). A listed line still runs and is reported as ``KNOWN``, but
does not fail CI, and the other lines of the same test are judged as usual.
A listed line that passes is printed as a note, so that its entry can be
removed. An entry that matches no unit testbench and no line of the test
lists is an error and fails the run.

.. list-table::
   :header-rows: 1

   * - test
     - what it shows
   * - unit/idx
     - index lookups during walks of every kind, /0 walks at one entry a
       cycle, held cycles, ECC correction and records
   * - unit/bf
     - exact positive vectors and kinds, release order over the two probe
       ports and the two ports into ``jl_rob``, query, entry and probe-work
       credits against a model of ``jl_req`` (pools full after every drained
       run), unloaded latencies, followers, full bank queues and a full
       ring, one error per bad read, engine writes under load, reset in
       mid-stream, and the rates of the section "Sizing" in design.rst at
       the full word count. Probe-work returns are checked every cycle: a
       negative answer no earlier than four cycles after a read of its word,
       and everything due, a follower's return at release included, once
       the port is below 127. Lone lookups with their queries in different
       banks must return the surplus at t+2 and every negative answer at
       t+6, and leave a cycle later for each positive answer that waits for
       one of the four positive ports, as must a lookup behind a slower head
       and the leader and follower of the example in design.rst. Runs of
       lookups positive at all 48 lengths, from full words and from words
       with bad parity, must complete, never release more than four positive
       answers a cycle from an empty stage, and pass at least two a cycle.
       An engine write to an idle bank must raise done in a+3 for a request
       that rises in a, the RAM must hold the word at every done, and a
       write requested during initialisation waits for it to end. A request
       held up for the cycle after its done, with its bank busy, must give
       one RAM write and one done, and the next request must be written. A
       lookup whose last answer is a positive one taken at once by an idle
       positive port must carry it, as must its follower, and a 20-query
       lookup behind a lookup without a query that left an empty ring at
       once must leave only with all of its answers
   * - unit/prb
     - longest-first probing against a model, duplicate copies during moves,
       double-bit errors, engine preemption, credit returns, and the oldest
       lookup granted within 24 cycles while both lanes contend for banks 0
       and 1 with lookups of 48 probes. A lookup that returns through the
       fall-back at every probe, behind six or one younger lookups of its
       lane that lose the banks to three of the other lane, must be granted
       within 12 cycles of its last grant, and every request it displaces
       must wait in the spare, still in flight
   * - unit/upd
     - statuses, relocations with every route always in one of its buckets,
       write order, fence, counter arithmetic, AXI rules, initialisation
   * - unit/rob, unit/csr
     - in-order release under backpressure with results on all four ports,
       head results and head pairs released cycle by cycle; every register,
       the seed window, the error log, statistics, and the C header against
       the RTL map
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
     - for each filter bank in turn, back-to-back IPv6 lookups whose /24
       and /40 queries all go to that bank, two a lookup, so its queue fills
       and the lanes and reassembly fill behind it. An insert into the bank
       goes in with each burst, and every answer is checked
   * - t_random_init
     - churn started from random register and RAM contents
   * - t_regs
     - reset values, access types, LKP_LIMIT written from 0 to 255 (values
       above 128 read 128), statistics after known traffic, interrupt
   * - t_invariants
     - every installed long route has its count, filter bits and mask bit,
       and every filter bit with a nonzero counter is set
   * - t_fmt_check
     - the testbench's H3 and SECDED agree with the block
   * - t_perf_lookup
     - lookup rate, probes per matching lookup and latency at full load,
       with the equation (3) prediction of the probe figure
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
   * - t_err_count
     - several errors read in one cycle: four bad ways of the matching
       bucket, eight of a lost route's two buckets (some uncorrectable), 16
       rounds of one to four bad ways of either kind at random places, an
       insert and a delete among bad entries, a /12 walk in each family over
       six corrected index entries under lookups of two other bad entries,
       and four bad filter words of one lookup. Every error must count at its kind
       (0x170 to 0x180) and set its ERR_STATUS bit, and the records logged
       plus 0x18C must equal the errors counted. Where the engine may read a
       bucket or an entry more than once, only the lower bound is checked
   * - t_eq4_bound
     - lookups positive at every length, alone and filling every slot
       (LKP_LIMIT 128), within 1,024 cycles. With ``+STREAM=n`` one IPv6
       address positive at all 48 lengths is looked up every cycle n times,
       so that every lookup after the first follows the one before it, and
       each lookup is checked against the bound by tag. With
       ``+SEEDS=bankpair`` all 72 seed rows are written through the seed
       window so that every key has hash-table banks 0 and 1 and the filter
       word depends only on family, length and the top 21 bits, the
       routes /17 to /64 of one address are inserted by commands, and
       rounds of 256 distinct addresses of its /21 (about 43 probes each)
       and a stream of one address run at LKP_LIMIT 128. A watcher fails
       the test as soon as the oldest lookup in flight is 1,024 cycles old
   * - t_same_route
     - short sequences of inserts, deletes and modifies of one route with no
       gap between them (insert then delete, delete then insert, a second
       insert, modifies of a missing route) at lengths 8 to 64 in both
       families, with and without a covering and a longer route, under
       full-rate lookups aimed at the route; then two routes that share a
       bucket or a filter word, their commands interleaved, and the
       invariants of t_invariants at the end. With ``+ZERO=1`` the /0 of
       each family is inserted and deleted back to back
   * - t_ecc_status
     - the status of insert, delete and modify with a double-bit error beside
       the installed route, in its own entry, and in bucket A or B of a
       missing route, and with a single-bit error in the route's own entry or
       in bucket A; the hash table
       unchanged after every refusal, engine records in the log, clear entry
       with its length and prefix fields set, and the route inserted again
       after a clear answering with its new next hop. For routes of 16 bits
       or less the route beside the bad entry is drawn so that the delete's
       covering search reads neither of its buckets, and a further case puts
       the double-bit error in a bucket of a shorter length. The delete must
       then end with ECC_ERROR and leave the route in place, while a modify
       still succeeds. With a covering route installed and the error only
       below its length, the delete must succeed and lookups answer the
       covering route. The test predicts the status of every delete from the
       covering search over the current table
   * - t_backpressure
     - the status port held for 20,000 cycles while commands queue up, with
       lookups at 0.9 per cycle or more and within 1,024 cycles; the
       response port held as long with LKP_LIMIT 24, and for a quarter of
       that with 255 and with 3, where exactly 24, 128 and 8 lookups must
       wait and 0x12C must count every cycle refused at the limit; every slot filled
       and LKP_LIMIT lowered to 8, after which no lookup may be accepted
       until fewer than 8 are in flight; then both ports held at random for
       200 to 4,000 cycles at a time. No lookup is ever accepted with
       LKP_LIMIT in flight. Every answer and status is checked once the
       ports open, and the invariants of t_invariants at the end
   * - t_reg_race
     - default next hops rewritten under lookups, STAT_CTRL cleared under
       lookups and commands (each counter between the events after the
       write's response and the events since it was issued), LOOKUP_EN and
       UPDATE_EN cleared under traffic (no transfer two cycles after the
       write's response), and the error log popped and ERR_STATUS cleared
       while an uncorrectable hash entry logs a record every cycle (records
       popped, left, lost and not logged add up to the errors counted);
       SEED_ROW 72 to 127 reading 0 and taking a commit with OKAY and no
       effect
   * - t_walk_ecc
     - double-bit errors in index entries inside the range of a short-route
       insert, modify and delete walk, with and without a covering route, and
       under a long-route insert and delete; afterwards every entry of the
       range must read clean and equal the entry that the table implies
   * - t_reloc_ecc
     - an insert that must relocate (the neighbourhood of t_kick_bound) with
       a double-bit error in a full way of every bucket one move away, in
       every free way two moves away, or both, under full-rate lookups of
       every member: OK or TABLE_FULL, a bad entry that held a route never
       overwritten, every other route still in one of its buckets
   * - t_parity_meet
     - one bit of a route cleared in its filter word (bad parity), then an
       insert or delete of another route in the same word, or the delete of
       the route itself, under lookups of both: the word must then equal its
       counter beat and hold the bits of every installed route. With
       ``+CREDIT``, at PROBE_POOL 48, four words that one IPv6 key has read
       negative get bad parity: the next lookup of the key must count
       exactly four errors at 0x180, with the records logged and 0x18C
       adding up to them, and the words must be rewritten from their
       counters; then the key and another address alternate while the words
       break again one by one, with every error accounted for
   * - t_write_share
     - short-route walks under full-rate lookups with WRITE_SHARE 0, 1, 2,
       3, 16 and 255 and KICK_LIMIT 63: every command completes, and the
       held cycles (0x128) stay within one in every WRITE_SHARE cycles (2
       for values below 2) of the command plus two, and the invariants of
       t_invariants hold at the end
   * - t_reset_meet
     - reset while initialisation zeroes the counter regions, in the middle
       of an IPv6 /0 walk under lookups, and while the engine rebuilds a bad
       index entry; a register write presented in the first cycle after each
       reset (a default next hop, CTRL.INIT, ERR_IRQ_EN) completes and takes
       effect, nothing is left initialised or flagged, and the table is
       empty and usable after initialisation. With ``+STREAM``, reset falls
       three times in a stream of IPv6 lookups positive at every length with
       up to 128 in flight. A PROBE_POOL write of 48, a lookup and an insert
       are presented in the first cycle after it: the write completes,
       neither ``s_lkp_tready`` nor ``s_cmd_tready`` rises before the table
       is initialised and enabled, and the stream then runs at the pool of
       48
   * - t_cover_ecc
     - a short route deleted under full-rate lookups while the hash-table
       entry of the route covering it has a double-bit error, in both
       families: the delete must give OK (the route itself is found
       cleanly), and every index entry of its range must then hold the
       covering route or read bad; the covering entry is then cleared and the
       covering route inserted again. Then a bad index entry under a covering
       route whose hash entry is bad must stay bad, with every lookup under
       it flagged, for three retry periods, and be rebuilt with the covering
       route once that route is cleared and inserted again
   * - t_probe_pool
     - lookups at 90% hits under nested routes with PROBE_POOL 0, 1, 47, 48,
       49, 100, 512 and 2,047 and LKP_LIMIT 128, each pool written with
       lookups stopped: the value reads back (2,047 as 512), nothing hangs,
       and every lookup completes within 1,024 cycles with the response port
       open. With ``+IN_FLIGHT`` the pool is written up and down 22 times
       while IPv6 lookups positive at every length or at a few lengths are
       in flight: every answer is checked, and afterwards an IPv6 stream at
       a pool of 48 must still flow. With ``+AFTER_RESET`` a request is
       held from the first cycle after a reset, alone and after a reset in
       mid-traffic, with the table not initialised: nothing is accepted,
       and 0x100 and 0x128 to 0x134 read 0
   * - t_bound_mix
     - the 1,024-cycle bound under a seed matrix, PROBE_POOL (48 to 512) and
       LKP_LIMIT (8 to 128) drawn per seed and written before any lookup.
       The matrix is random, puts every key on hash-table banks 0 and 1
       (pair), makes the filter word and bits depend only on the /16 with
       /17 to /21 in one filter bank (flat), or does both and also drops the
       length from the filter word and bits (worst). Nested routes are
       inserted by commands under two /21s of each family. Bursts of distinct
       addresses of one /21 or /16, one-address streams and mixed families
       then run with the response port open. Every answer and every
       lookup's latency is checked, by tag. ``+MATRIX=`` fixes the kind
   * - t_filter_credit
     - IPv6 lookups positive at all 48 lengths alternating with lookups of
       the same /16 positive at 2 to 12 lengths, some of them matching a
       route, so that negative answers return while positive ones wait for
       their ports, with the response port open, stalled, and at PROBE_POOL
       48. Every answer and tag is checked, the filter queries (0x118) must
       be 48 a lookup and the positive ones (0x11C) at least the forced
       count
   * - t_positive_ports
     - lone lookups positive at exactly 1 to 12 lengths in one cycle, every
       query in its own filter bank, in IPv4 and in IPv6 with up to 16 and
       with 17 to 32 queried lengths. The longest positive length answers,
       so each takes one probe and must take 15, 16 or 17 cycles, one more
       for each further group of four positive answers. Then bursts of
       lookups under nested routes at 10 to 48 lengths (about 14 positive
       answers a lookup) at LKP_LIMIT 128 and 24, the response port open and
       stalled, with and without followers. Every answer and tag is checked,
       the filter queries, positive answers, probes and lookups without a
       probe (0x118, 0x11C, 0x120, 0x188) must equal the sums that the model
       and the filter words give, and with the response port open every
       lookup must be answered within 1,024 cycles
   * - t_release_mix
     - IPv6 lookups of 33, 40 and 48 queried lengths at random among IPv4
       lookups of none, one and sixteen, back to back, so that lookups of
       three reassembly entries and of one, with and without positive
       answers, leave the filter stage together. A fifth are followed by a
       follower and a tenth by a twin that differs inside the queried
       lengths and must not borrow. It runs at LKP_LIMIT 128 and 24 with the
       response port open and stalled 30% and 60%, checked as in
       t_positive_ports. Then lone leaders with no to three probes, each
       followed by a follower once its response has left: the leaders must
       take the table's latency plus a cycle for each further query in the
       busiest bank (IPv6 of three groups included), the followers 8, 13, 16
       or 19 cycles, and a twin and a lookup after an insert the latency of
       a lookup that reads the filter. With ``+LEADERS=n`` n more lone
       IPv6 leaders of three groups are timed, three to a chain, answered
       at its shortest length after none, one or two misses
   * - t_latency_reset
     - the five unloaded latencies of the Performance section (7, 10, 15,
       18, 21) for lookups whose 16 IPv4 or 32 IPv6 queries go to as many
       filter banks. A lookup offered from the first cycle after a reset is
       held through initialisation and the commands that build its case,
       must be accepted in the cycle in which ``bvalid`` of the LOOKUP_EN
       write rises, and must take its figure. The same cases are then timed
       on a populated table, each after a stretch of lookups and commands.
       The statistics must count the case's queries, positive answers and
       probes. One family per line of the test list
   * - t_full_churn
     - 1,010 long routes offered to a hash table of 1,024 entries, then
       inserts, deletes and modifies under lookups of installed routes, so
       that most inserts relocate and some fail with TABLE_FULL (25 on the
       test list's seed); relocations must occur, and the invariants of
       t_invariants hold at the end, so a failed insert must leave its
       counters as they were

The tests that run at a small PROBE_POOL check intake against it: a
request is accepted only with 48 probe-work credits free, and a lookup holds
all of its 16 or 48 until the credits of its unlisted lengths come back
seven cycles after acceptance, so the reservations of the lookups accepted
in the six cycles before an acceptance must leave 48 of the pool. While the
pool is written under traffic, the larger of the old and new value applies
until eight cycles after the write's response.

A line marked ``random-start`` starts every register and RAM of ``jl_top``
from random two-state values drawn from the line's seed. Where the reset
synchronizer's output starts low, the simulator sees no falling edge on it
and would clear each register only at its first clock edge, while silicon
clears it as soon as the reset is low. For such lines the runner defines
``JL_TB_RANDOM_START``, and the testbench then holds the synchronized reset
high until ``rst_n`` has fallen and releases it, so that its falling edge
clears every register before the first clock edge, whatever the start.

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

A second table, ``dv/tests/cases/route_lengths_public.txt``, is shaped like
a public routing table and is selected with ``+TABLE=public``
(``t_perf_lookup`` 111 and ``t_perf_update`` 112 at reduced size, 207 and
208 at full size). IPv4 runs from /8 to /32 with 60% /24, and /25 to /32 are
present as internal routes. IPv6 holds every length from /19 to /64, with
45% /48 and 12.5% /32 ahead of /44, /40, /36, /29, /56 and /64, and at least
0.2% at each other length up to /47. The family share, the load and the
lookups are those of the first table.

The ``spread`` lines of that file place the routes of a family under a fixed
set of /16s in random order, and the /16 of rank r takes a share in
proportion to 1/r^S. We use 32,768 IPv4 /16s with S = 0.8 and 1,024 IPv6
/16s with S = 1. A route longer than /16 then nests only under routes of /16
or longer, so it stays under a ranked /16. An IPv4 /16 holds only 256 /24s,
so the busiest IPv4 /16s fill up at 450 to 650 routes, well short of their
1/r^0.8 share. A draw that repeats an existing route is retried with its
family and length kept, so that the 70/30 split and the /24 share hold. At
full size about 27,800 IPv4 /16s and all 1,024 IPv6 /16s receive routes, and
the busiest IPv6 /16 takes 11% to 15% of the IPv6 routes, depending on the
seed. Without ``spread`` lines the generator draws prefixes over the whole
address space, as for the first table.

The table builder prints, for each family, the ten /16s with the most
routes of /16 or longer and the number of lengths above /16 under each.
The queried lengths of a lookup are the lengths above /16 present under its
/16, which are its filter queries. ``t_perf_lookup`` prints their histogram
and mean, per family and for both, and predicts its probe figure from
equations (3) and (6) over the same lookups:

.. code-block:: text

   predicted = (N_long + f * (C_long + Q_short + Q_none)) / (N_long + N_short)

``N_long`` and ``N_short`` count the lookups matched above /16 and at /16
or less. ``C_long`` sums the candidate lengths above the match of the first
group, and ``Q_short`` and ``Q_none`` sum the queried lengths of the second
group and of unmatched lookups, because the block counts the false-positive
probes of every lookup against the matching ones. ``f`` is printed from
equation (6) at 16 bits per route (0.000459) and as measured on the lengths
that hold no route for the address. The test also prints the measured and
predicted probes of lookups matched above /16, per family and for both. The
targets are checked on the measured figures.

``make queried-lengths`` (``ROUTE_TABLE``, default ``public``) builds the
full-size table in the builder's shadow only (``+TABLE_ONLY``), draws
200,000 lookups as the lookup source does without sending them, and writes
the probability of each number of queried lengths, both families mixed, to
``dv/tests/cases/queried_lengths_<table>.txt``. No lookup reaches the block,
so the run takes seconds.

The lines measure the following. The reduced-size lines run 20,000
lookups on 8,192 routes offered, and the full-size lines of the second table
(207 and 208) 200,000 lookups on 524,288.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - route_lengths.txt, reduced
     - route_lengths_public.txt, reduced
     - route_lengths_public.txt, full size
   * - lookups per cycle
     - 0.99 or more
     - 0.9976
     - 0.3844
     - 0.1185
   * - hash probes per matching lookup
     - 1.02 or less
     - 0.9809
     - 0.9925
     - 0.9436
   * - equation (3) prediction, f of equation (6) and measured f
     -
     - 0.9771, 0.9813
     - 0.9835, 0.9907
     - 0.9214, 0.9418
   * - probes per lookup matched above /16, IPv4 and IPv6
     -
     - 1.0017, 1.0069
     - 1.0047, 1.0162
     - 1.0072, 1.0473
   * - median and 99.9th percentile latency (cycles)
     - 24 and 64 or less
     - 21, 24
     - 43, 91
     - 108, 223
   * - queried lengths per lookup, IPv4, IPv6 and both
     -
     - 3.28, 5.16, 4.23
     - 4.59, 14.43, 9.50
     - 6.55, 29.58, 18.03
   * - lookups per cycle with updates
     - 0.93 or more
     - 0.9997
     - 0.4033
     - 0.1382

In the full-size table 13% of all lookups meet 46 lengths above /16. The
filter stage packs sixteen lengths into one pass, so a /16 with more lengths
takes further passes and the second table misses the rate and latency
targets at both sizes. Its four lines are listed in
``dv/tests/known_issues.txt``.

Coverage
--------

``make coverage`` measures line and branch coverage of ``rtl/`` in
Verilator, with assertions on and every bound checker in the build. The
runs are listed in ``dv/coverage/runs.txt``: every unit testbench, and ten
top-level tests at reduced table sizes (``JL_TB_HT_BUCKET_AW`` 5,
``JL_TB_BF_WORD_AW`` 5). The sizes change only the depth of the RAMs and the
width of their addresses, so the lines and branches are those of the full
block. Each unit file list is built once, and all top-level runs share one
build, in which the test is chosen by plusargs. The counts of all runs are
merged, and the figures cover the design files ``rtl/*.v`` only. The
checkers in ``rtl/sva/`` and the testbench are not instrumented.

``scripts/coverage.py`` fails the target when a build or a run fails, when
lines or branches are below 90%, when a cover point was never hit, and when
a labelled cover property of ``rtl/sva/`` is missing from the merged counts
(a cover module that no build took). Lines and branches that are left out
are listed in ``dv/coverage/exclusions.txt``, each with its reason, and an
entry that matches nothing is an error too. The report is
``build/coverage/report.txt``, with the run times, the figures per file and
every cover point's count, and the source annotated with counts is in
``build/coverage/annotated/``.

Build
~~~~~

Verilator copies every task into each of its callers, so the top-level
testbench's main process, a single coroutine, holds every test with all of
its helpers unrolled. With every test called it was 61 MB of C++, and its
compile set the length of the whole target. The coverage build therefore
defines ``JL_TB_COVERAGE_TESTS``, under which the test dispatch of
``dv/tb/jl_tb_top.sv`` and ``dv/tests/perf_tests.svh`` calls only the ten
tests of the coverage runs. The other tests are still compiled but never
called, so Verilator drops them and the process shrinks to 28 MB. A test
added to the coverage runs must be moved into that set, or its run stops
with "unknown test". The simulator's builds do not set the define and are
unchanged.

The process is compiled without optimisation by
``dv/coverage/verilated.mk`` (any file over 4 MB takes the flags of the
cold code), and the rest of the model at ``-O1``. Two other ways of
speeding up the build were tried and dropped:

* ``-fno-inline-funcs`` cut the whole model from 82 MB to 22 MB of C++, but
  it also keeps the design's own functions out of line, and Verilator
  refuses (``IMPURE``) the ones that read module signals, because it cannot
  order them. Waiving that would put the RTL's scheduling at risk.
* clang++ 14 at ``-O0`` ran out of memory at 19 GB on the 61 MB file. On
  the model built with ``-fno-inline-funcs``, which has no large file, it
  took as much processor time as g++ 12 (192 s against 178 s), so g++
  stays.

``-O2`` for the model made the runs no faster (25.3 s of processor time
for ``t_cmd_status`` either way, and 4% less for ``t_kick_bound``), so the
model stays at ``-O1``.

Builds and runs share one pool of ``COVERAGE_PROCESSES`` slots, and each
build compiles with ``COVERAGE_JOBS`` jobs. Both default to ``JOBS``, the
number of cores. The top-level build starts first, and the runs of a build
start as soon as it is done, in the order of ``runs.txt``. The unit builds
and runs are started at a lower priority (nice 5) so that they do not slow
the top-level build, which with ``t_reset`` after it is the critical path.

The testbench's RAM backdoor (``dv/tb/jl_tb_backdoor.sv``) serves every
access in one process woken by an event. In Verilator each such handshake
is another pass of the scheduler within the same time step, so a table
cleared or built in zero time (``t_kick_bound``, ``t_eq4_bound``) ran past
the convergence limit and stopped with ``DIDNOTCONVERGE``. In Verilator
the access task therefore calls the access function directly, and the
other simulator keeps the event.

Cover points
~~~~~~~~~~~~

The cover properties sit in bound modules ``rtl/sva/jl_cov_*.sv``, which
only the coverage build reads, and the labelled covers of the checkers in
``rtl/sva/*_chk.sv`` count too. Cover points inside a generate loop are
counted per instance (``--coverage-per-instance``), and the counts of the
instances of one module are added up. The hits are those of the last run
(see Results), and for a group of points they give the fewest and the most
of any one point. The filter stage's points (``jl_cov_bf``) are from the
coverage run of the continuous-integration script on the reworked filter
stage, which measured 99.5% of lines (1,655 of 1,664), 99.1% of branches
(993 of 1,002) and every one of its 103 cover points hit; the other rows
are from the run described under Results.

.. list-table::
   :header-rows: 1

   * - cover point
     - module, signals
     - hits
   * - status code 0 to 6 returned
     - ``jl_cov_top``: ``m_sts`` handshake and bits 19:16
     - 1 to 3,860
   * - reset asserted with a port busy, for each of the 14 valid signals
     - ``jl_cov_top``: valid at the last edge before ``rst_n`` is seen low
     - 1 to 5
   * - a walk takes a held cycle
     - ``jl_cov_top``: ``idx_req_hold_req`` with ``req_idx_rd_valid`` low
     - 8,192
   * - bank queue full, for each of the 32 banks
     - ``jl_cov_bf``: the issue side's room count of the bank at 0
     - 37 to 61
   * - a word read for two or more queries
     - ``jl_cov_bf``: two or more entries of a bank marked read
     - 1,660
   * - a lane with three or more queries waiting
     - ``jl_cov_bf``: the occupancy of any lane
     - 43,036
   * - a lookup with more than 32 queries
     - ``jl_cov_bf``: a second query for some lane in the pack register
     - 12,493
   * - a lookup of three reassembly entries, the ring more than half full
     - ``jl_cov_bf``: span 3 in the pack register, ring occupancy over 32
     - 12,493 and 1,969
   * - two lookups released in one cycle
     - ``jl_cov_bf``: the pair release of ``jl_bf_reasm``
     - 91,339
   * - a pair of releases to both ``jl_rob`` ports, to both probe ports,
       and to one of each
     - ``jl_cov_bf`` (``c_pair_rob``, ``c_pair_prb``, ``c_pair_mixed``)
     - 19,974, 7,967 and 31,844
   * - a lookup with no query sent on in its allocation cycle
     - ``jl_cov_bf``: the release from the pack register at an empty ring
     - 13,421
   * - a follower taken
     - ``jl_cov_bf``: a follower in the pack register
     - 13,177
   * - both probe lanes granted in one cycle
     - ``jl_cov_prb`` on ``jl_prb_arb``
     - 9,032
   * - a retry loaded, a retry sent back through the pick, an ECC fall-back
     - ``jl_cov_prb_lane`` on ``jl_prb_lane``, per lane
     - 19,746, 5,097 and 1,719
   * - relocation found at depth 1, 2 and 3
     - ``jl_cov_reloc`` on ``jl_upd_reloc``
     - 24 to 158
   * - a saturated counter decremented
     - ``jl_cov_cnt`` on ``jl_upd_cnt``
     - 653
   * - error kinds 1 to 5 reported to the log
     - ``jl_cov_log`` on ``jl_csr_log``
     - 184 to 782
   * - a bank reads one word for three queries
     - ``jl_bf_bank_chk`` (``c_group_three``)
     - 1
   * - a bad entry reported, both lanes writing, a report dropped, a held walk
     - ``jl_idx_chk`` (``c_bad_report``, ``c_both_lanes_write``, ``c_drop``,
       ``c_hold``)
     - 13, 50,619, 65 and 8,368
   * - all slots in flight, a held request, a shared query
     - ``jl_req_chk`` (``c_full``, ``c_held``, ``c_same``)
     - 43,301, 8,192 and 2,786
   * - a fix that ends well, one that fails, a relocation chain
     - ``jl_upd_chk`` (``c_fix_ok``, ``c_fix_fail``, ``c_reloc_chain``)
     - 13, 2 and 1,330

Results
~~~~~~~

The last ``make coverage`` ran with ``COVERAGE_JOBS=4`` and
``COVERAGE_PROCESSES=4`` under ``nice`` on the shared 8-core machine, at a
load average of 30 to 40 from other work. Every build and every run passed
except ``t_reset``, which ran into the limit of 900 s of wall time that
the target then had (it is now 30 minutes, ``COVERAGE_TIMEOUT``). The same
binary and seed, run again by hand, passed in 443 s. With its counts merged
with the others (``scripts/coverage.py --report-only``) the figures are:

.. list-table::
   :header-rows: 1

   * - measure
     - covered
     - bar
   * - lines of ``rtl/*.v``
     - 1,515 of 1,524 (99.4%)
     - 90%
   * - branches of ``rtl/*.v``
     - 929 of 940 (98.8%)
     - 90%
   * - cover points
     - 86 of 86
     - all

These figures are from the tree before every detected memory error was
counted by kind (``jl_csr``, ``jl_csr_stats``, ``jl_prb``, ``jl_prb_err``
and ``jl_idx``), and the target has not been run in full since. The error
count test that came with that change (``t_err_count``) is not among the
coverage runs. Called from the coverage build it adds 44 MB of C++ to the
main process (72 MB in all), which would make the build as slow as before.
It needs a top-level build of its own, or a smaller form in Verilator.

The processor time of each run, and what no other run reaches, were as
follows. The tests that add nothing of their own are kept because they
cost little and none of them is on the critical path.

.. list-table::
   :header-rows: 1

   * - run
     - processor time (s)
     - reached by this run only
   * - ``t_reset`` seed 12
     - 326
     - the 14 reset-busy points
   * - ``t_walk_rate`` seed 19
     - 138
     - the held walk (``c_walk_held``, ``c_held``), 2 lines, 1 branch
   * - ``t_insert_fail`` seed 105
     - 104
     -
   * - ``t_cnt_error`` seed 11
     - 88
     - status 5
   * - ``t_eq4_bound`` seed 110
     - 41
     - 1 branch
   * - ``t_ecc_double`` seed 107
     - 29
     - status 6
   * - ``t_parity`` seed 108
     - 29
     -
   * - ``t_bank_burst`` seed 26
     - 26
     -
   * - ``t_cmd_status`` seed 4
     - 26
     - status 4
   * - ``t_kick_bound`` seed 106
     - 24
     -
   * - ``unit/upd``
     - 51
     - ``c_saturated_decrement``, ``c_fix_fail``, 19 lines, 31 branches
   * - ``unit/idx``
     - 12
     - ``c_drop``, 7 lines, 2 branches
   * - ``unit/bf``
     - 8
     - ``c_group_three``, 1 branch
   * - ``unit/prb``
     - 3
     - 4 lines, 10 branches
   * - ``unit/csr``
     - 0.04
     - 22 lines, 18 branches
   * - ``unit/rob``
     - 1
     -

The whole target took 38 minutes there, and 2,343 s of processor time. On
the 8-core CI machine it runs alone after ``make test``, and its length is
then set by the critical path: the top-level Verilator run (33 s), the
compile of the main process (125 s when measured alone), the link and
``t_reset`` (276 to 326 s in the runs so far). That gives about 8 to 9
minutes against the budget of 10. In ``.ci/run`` on a clean clone, on the
same machine with layouts running beside it, the target took 540 s and
measured 99.4% of lines and 98.8% of branches. It has not been timed on an
idle machine. The processor times above were taken on the loaded machine
and are likely to be high.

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
reassembly, which is a bounded check of 6 cycles from reset that is not
shown to reach every state. The relocation engine's property that every
moved entry stays in one of its two buckets at every write is proved by
k-induction with helper invariants. A task that does not finish is a
failure, and every task runs in the full run.

The relocation proof's cover of a complete execution is bounded. A one-move
relocation cannot end before step 72 from reset, because the search has
to expand both roots first, so the ``cover_exec`` task looks only at steps
72 to 79 (depth 80, skip 72). With the bucket port answering at once and
only the watched entry's ways valid, it reaches a move of the watched
entry and the end of the execution in step 72, in 178 s. The method is
described in ``formal/README.rst``.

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
exactly once elsewhere in the file, or on the one line that matches it
with its spacing. A row whose text is gone, or whose fault does not build,
leaves the table for its notes section (``check --drop-gone``, ``leave``),
with the reason, and its id is never used again. ``draw`` then fills the
table to 30 rows, half in control logic, and never takes a line that a row
has left. The notes section also gives the reasons of rows that left in
earlier revisions.

M040, drawn on the reassembly of the 64-entry ring, left with its line,
and M043 was drawn in its place (``rtl/jl_upd_reloc.v``); it survived the
update engine's testbench and is proved equivalent as ``formal/M043``. On
the filter stage of this revision no row's line was gone. M001, M038 and
M041 moved with their text. M038 now runs against t_bank_burst, because
the filter unit testbench's cycle checks changed with the stage. A full
``make mutants`` on the merged filter stage, beside other jobs on a loaded
machine, passed with 19 rows killed, 9 proved and 2 waived (M001 and M027,
argued in the table and in ``formal/mutants/README.rst`` but not proved).
It took 1,803 s with ``JOBS=3``.

Not yet in place
----------------

The full test list is too slow in Verilator for CI and is not part of
``make coverage``. Formal proofs cover a subset of units at reduced
sizes, and the reassembly proof is bounded (``formal/README.rst``).
