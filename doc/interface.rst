Juneau-LPM interface specification
==================================

Juneau-LPM holds IPv4 routes of length 0 to 32 and IPv6 routes of length 0
to 64 in any mix and answers one longest-prefix-match lookup per clock. This
document gives everything that is visible at the block's ports and registers.
A verifier can build the reference model and the testbench from it alone.

The block has one clock (``clk``) and one active-low reset (``rst_n``).
Every stream is AXI4-Stream with ``tvalid``/``tready`` and no other side
band, and every bus follows AXI4 or AXI4-Lite. Numbers of bits count from 0
at the least significant end.

Routes and the lookup answer
----------------------------

A route is a family (0 for IPv4, 1 for IPv6), a length ``L`` and a prefix.
Prefix bits are numbered from the most significant address bit. IPv4 uses
the 32-bit address, IPv6 the upper 64 bits of the 128-bit address, so an
IPv6 route longer than 64 cannot be expressed and the low 64 address bits of
an IPv6 lookup never affect its answer.

Internally and in commands a prefix is carried in *key form*: a 64-bit field
whose bit 63 is the first prefix bit. An IPv4 prefix fills bits 63:32 and
bits 31:0 are zero. An IPv6 prefix fills bits 63:0 with address bits
127:64. Bits of the key-form field below the route's length must be zero.

The answer to a lookup of address ``A`` in family ``F`` is the installed
route of family ``F`` with the greatest length whose prefix equals the first
``L`` bits of ``A``. A /0 route matches every address of its family. When no
route matches, the answer is the family's default next hop from the
registers (``DEFAULT_NH_V4`` or ``DEFAULT_NH_V6``). IPv4 and IPv6 routes
never match each other's lookups, even when their bits are equal.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - the only clock, 600 MHz target
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_lkp_tvalid``, ``s_lkp_tready``, ``s_lkp_tdata``
     - in, out, in
     - 1, 1, 160
     - lookup requests
   * - ``m_rsp_tvalid``, ``m_rsp_tready``, ``m_rsp_tdata``
     - out, in, out
     - 1, 1, 48
     - lookup responses
   * - ``s_cmd_tvalid``, ``s_cmd_tready``, ``s_cmd_tdata``
     - in, out, in
     - 1, 1, 128
     - route commands
   * - ``m_sts_tvalid``, ``m_sts_tready``, ``m_sts_tdata``
     - out, in, out
     - 1, 1, 32
     - command status, one per command
   * - ``s_axil_*``
     - slave
     - 12-bit address, 32-bit data
     - registers (AXI4-Lite; ``awprot`` and ``arprot`` are ignored)
   * - ``m_axi_*``
     - master
     - 32-bit address, 256-bit data, 4-bit ID
     - counter memory (AXI4)
   * - ``irq``
     - out
     - 1
     - level interrupt, the OR of the enabled error status bits

Lookup request (``s_lkp_tdata``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 127:0
     - address. IPv4 in bits 31:0 (bits 127:32 are ignored), IPv6 in
       bits 127:0 (bits 63:0 are ignored)
   * - 143:128
     - tag, returned unchanged in the response
   * - 144
     - family, 0 for IPv4 and 1 for IPv6
   * - 159:145
     - reserved, ignored

Lookup response (``m_rsp_tdata``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - value
   * - 15:0
     - tag
     - the request's tag
   * - 35:16
     - next hop
     - the matched route's next hop, or the family's default next hop
   * - 42:36
     - length
     - the matched route's length (0 to 64); 0 when no route matched
   * - 43
     - match
     - 1 when a route matched (a matching /0 route gives match 1, length 0)
   * - 44
     - default
     - 1 when the next hop is the family default
   * - 45
     - error
     - 1 when an uncorrectable memory error ended the lookup
   * - 46
     - family
     - the request's family
   * - 47
     - reserved
     - 0

Exactly one of these three cases holds for every response:

.. list-table::
   :header-rows: 1

   * - case
     - match
     - default
     - error
     - next hop and length
   * - a route matched
     - 1
     - 0
     - 0
     - the route's
   * - no route matched
     - 0
     - 1
     - 0
     - family default, 0
   * - uncorrectable error
     - 0
     - 1
     - 1
     - family default, 0

An error response is given when the lookup met an uncorrectable error in its
index entry, or when a hash-table probe that found no clean matching entry
read an entry with an uncorrectable error. A lookup whose longest match was
found by a probe that read cleanly, or whose answer came from a probe made
before any erroneous read, is answered normally. An uncorrectable error
never yields a wrong next hop without the error flag. The default next hop
is the register value when the response is formed, which is never earlier
than the lookup's acceptance.

Every accepted request produces exactly one response, and responses leave
in the order the requests were accepted. ``m_rsp_tdata`` is stable while
``m_rsp_tvalid`` is high and ``m_rsp_tready`` is low.

Route command (``s_cmd_tdata``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 3:0
     - opcode: 1 insert, 2 delete, 3 modify, 4 clear entry; any other value
       is a bad command
   * - 4
     - family
   * - 11:5
     - length
   * - 15:12
     - reserved, ignored
   * - 31:16
     - command tag, returned in the status
   * - 51:32
     - next hop (insert and modify)
   * - 63:52
     - reserved, ignored
   * - 127:64
     - prefix in key form (insert, delete, modify)
   * - 66:64, 80:67, 82:81
     - for clear entry only: hash-table bank, bucket and way

Command status (``m_sts_tdata``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 15:0
     - command tag
   * - 19:16
     - status code (table below)
   * - 23:20
     - opcode, as received
   * - 29:24
     - moves: entries relocated by an insert, otherwise 0
   * - 31:30
     - reserved, 0

.. list-table::
   :header-rows: 1

   * - code
     - name
     - meaning
   * - 0
     - OK
     - the command took effect
   * - 1
     - EXISTS
     - insert of a route that is already installed; nothing changed, the
       installed next hop is kept
   * - 2
     - NOT_FOUND
     - delete or modify of a route that is not installed, or clear entry of
       an entry that reads without an uncorrectable error; nothing changed
   * - 3
     - TABLE_FULL
     - insert that found no free way within ``KICK_LIMIT`` moves; nothing
       changed
   * - 4
     - BAD_CMD
     - malformed command; nothing changed
   * - 5
     - MEM_ERROR
     - the counter memory answered SLVERR or DECERR (see below)
   * - 6
     - ECC_ERROR
     - an uncorrectable error in a hash-table entry decided the outcome;
       nothing changed

A command is malformed when its opcode is not 1 to 4, its length exceeds 32
(IPv4) or 64 (IPv6), or a key-form prefix bit at or below the length is set
(for IPv4 this includes any of bits 31:0). Clear entry is malformed when a
bucket bit above the configured bucket depth is set. Length and prefix are
not checked for clear entry.

Command semantics
-----------------

Commands execute one at a time in arrival order, and each command's effect
is complete before the next starts. Exactly one status is returned per
command, in command order. No command is accepted while a status waits
for ``m_sts_tready``, although ENGINE_BUSY may then read 0. A route is
identified by family, length and prefix. The next hop is its only data.

Insert
   EXISTS if the route is installed. ECC_ERROR if it is not found cleanly
   and either of its two candidate hash-table buckets holds an entry with an
   uncorrectable error. TABLE_FULL if no free way can be made within
   ``KICK_LIMIT`` moves. Otherwise the route is installed and the status is
   OK with the number of relocations. A relocation never makes an installed
   route unreachable.

Delete
   NOT_FOUND if the route is not installed and neither candidate bucket
   holds an uncorrectable entry, ECC_ERROR if it is not found cleanly and
   one does. Otherwise the route is removed and the status is OK. An
   uncorrectable entry beside a clean match does not stop delete or modify.
   A route of length L of 16 or less is replaced in the index by the route
   that covers it, found by looking up the lengths L-1 down to 0 in turn.
   The search stops at the first length with a clean match, and the
   buckets of shorter lengths are not read. If a length has no clean match in its two candidate buckets and one of
   them holds an uncorrectable entry, the covering route cannot be known, so
   the delete ends there with ECC_ERROR and nothing changed. Software clears
   the bad entry, reinserts the route it held and deletes again.

Modify
   The same checks as delete on the route's own buckets. Otherwise the
   route's next hop is replaced. A modify does not search for a covering
   route, so an uncorrectable entry in a bucket of a shorter length does
   not affect it.

Clear entry
   If the hash-table entry at the given bank, bucket and way reads with an
   uncorrectable error, it is made empty and the status is OK. Otherwise
   NOT_FOUND. The route that the entry held, if any, is lost without its
   filter counters or length count being reduced. Software reinserts it.
   The surplus counts only cause extra filter positives. A route of 16 bits
   or less also lives in the index entries it covers, so lookups keep
   answering it with its old next hop until it is reinserted, and the
   reinsert replaces that next hop. To remove such a route instead, software
   inserts it and then deletes it.

Counter memory errors
   A command first reads the counter beats it will change, and no others.
   A modify, a command on a route of length 16 or less and a command ending
   with EXISTS, NOT_FOUND, TABLE_FULL, ECC_ERROR or BAD_CMD read none. A
   read error ends a command with MEM_ERROR and nothing changed. An insert
   writes its counter beats before any table change, so a write error ends
   it with MEM_ERROR, the route not installed, and counts that may be too
   high. A delete of a route longer than 16 removes the route from the table
   before it writes its counters, so a write error ends it with MEM_ERROR
   and the route removed, and counts that may be too high. In every case ``ERR_STATUS``
   bit MEM_ERR is set and a record is logged. Counts that are too high never
   cause a wrong answer.

While lookups run
~~~~~~~~~~~~~~~~~

Every lookup returns the answer of the route table as it was either before
or after each command that ran while the lookup was in flight, never a third
value. The engine fences between commands so that a lookup overlaps at most
one command. A relocation, an index rewrite or a filter change never
exposes an intermediate state. The order of a lookup and a command that
meet on one route, /16, filter word, bucket or index entry is free: the
answer is the one before or the one after the command.

Each lookup in flight with a command gives the answer before or after it
on its own. A later lookup, of the same address or another, can therefore
give the answer before a command whose effect an earlier lookup gave. For
example, of two lookups of one address accepted a cycle apart while an
insert of a longer covering route runs, the earlier can answer with the new
route and the later with the old one. Lookups leave in request order.
Statuses leave in command order. A lookup accepted after a status left the
block sees that command's effect. A lookup whose response left the block
before a command was accepted does not.

Registers
---------

Registers are 32 bits wide at word addresses, and address bits 1:0 are
ignored. Byte strobes are honoured.
A write to a read-only register is ignored with OKAY. An access to an
address not listed returns SLVERR, and a read of it returns 0. Reads and
writes may arrive in any order relative to each other; the block handles one
write and one read at a time, and ``awvalid`` and ``wvalid`` may come in
either order.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x4A4C504D
     - constant
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - constant
   * - 0x008
     - CTRL
     - RW
     - 0
     - bit 0 LOOKUP_EN, bit 1 UPDATE_EN, bit 2 INIT (write 1 to start,
       ignored while INIT_BUSY is set, reads 0), bit 3 INIT_SKIP_CNT (do not
       zero the counter memory, reads back as written)
   * - 0x00C
     - STATUS
     - RO
     - 0
     - bit 0 INIT_BUSY, bit 1 INITIALISED (set when the first
       initialisation ends and kept through later ones), bit 2 ENGINE_BUSY
       (a command, a repair or initialisation is running, a command until
       its status is ready to leave), bit 3 CNT_STALE (set by every counter
       memory error, those of the zeroing bursts included, and cleared when
       an initialisation starts writing, with or without INIT_SKIP_CNT)
   * - 0x010
     - ERR_STATUS
     - W1C
     - 0
     - sticky: bit 0 IDX_CORR, 1 IDX_UNCORR, 2 HT_CORR, 3 HT_UNCORR,
       4 BF_PARITY, 5 MEM_ERR, 6 LOG_OVERFLOW, 7 CNT_SAT. An error detected
       in the cycle of a write that clears its bit leaves the bit set
   * - 0x014
     - ERR_IRQ_EN
     - RW
     - 0
     - same bits; ``irq`` is the OR of ERR_STATUS AND ERR_IRQ_EN
   * - 0x018
     - DEFAULT_NH_V4
     - RW
     - 0
     - bits 19:0
   * - 0x01C
     - DEFAULT_NH_V6
     - RW
     - 0
     - bits 19:0
   * - 0x020
     - WRITE_SHARE
     - RW
     - 16
     - bits 7:0; the engine holds lookup intake for at most one cycle in
       every WRITE_SHARE cycles. Values below 2 act as 2. A write applies
       from the cycle in which ``bvalid`` of its response rises
   * - 0x024
     - KICK_LIMIT
     - RW
     - 3
     - bits 5:0; most relocations an insert may make. Values above 3 act
       as 3. A write applies to the commands accepted from the cycle in
       which ``bvalid`` of its response rises, and a command accepted
       before may use either value
   * - 0x028
     - PROBE_POOL
     - RW
     - 512
     - bits 10:0; probe-work credits. A write of a value above 512 stores
       512, and values below 48 act as 48. A write may come at any time.
       The register changes in the cycle in which ``bvalid`` of the write
       rises. A write that changes the pool in use then refuses intake for
       one cycle, and the new pool applies from the next. With the address
       and data handshakes in cycle P and ``bvalid`` rising in P+2, a raise
       first admits more at P+4 and a lowered pool stops intake at P+3.
       A pool written below the credits held by lookups in flight holds
       intake until enough of them have come back. The 1,024-cycle bound
       is stated for a pool that has not changed since the oldest lookup
       in flight was accepted
   * - 0x02C
     - FCNT_BASE
     - RW
     - 0x00000000
     - byte address of the filter counters, bits 4:0 read 0
   * - 0x030
     - LCNT_BASE
     - RW
     - 0x00400000
     - byte address of the length counts, bits 7:0 read 0
   * - 0x034
     - LKP_LIMIT
     - RW
     - 24
     - bits 7:0; the most lookups in flight (accepted and not yet
       answered). A write of a value above 128 stores 128, and values below
       8 act as 8. It may be changed at any time. A value below the number
       in flight only holds intake until enough responses have left
   * - 0x040
     - SEED_ROW
     - RW
     - 0
     - bits 6:0, seed row 0 to 71 for the window
   * - 0x044
     - SEED_DATA0
     - RW
     - row 0
     - write: stage bits 31:0; read: bits 31:0 of the selected row as
       used, fixed bank bits included
   * - 0x048
     - SEED_DATA1
     - RW
     - row 0
     - write: stage bits 63:32; read: bits 63:32 of the row
   * - 0x04C
     - SEED_DATA2
     - RW
     - row 0
     - write: bits 86:64 and commit the three staged words to the row,
       whatever the strobes. A byte whose strobe is clear keeps its value
       from the last SEED_DATA2 write that was not refused (0 after reset).
       Read: bits 86:64 of the row
   * - 0x060
     - LOG_COUNT
     - RO
     - 0
     - records in the error log (0 to 16)
   * - 0x064
     - LOG_OVERFLOW
     - RW
     - 0
     - records lost because the log was full, saturating at 0xFFFFFFFF;
       any write clears it, whatever its strobes
   * - 0x068
     - LOG_WORD0
     - RO
     - 0
     - word 0 of the oldest record, 0 when the log is empty
   * - 0x06C
     - LOG_WORD1
     - RO
     - 0
     - word 1 of the oldest record, 0 when the log is empty. A read pops
       the record, and pops nothing when the log is empty
   * - 0x080
     - STAT_CTRL
     - WO
     - 0
     - write bit 0 as 1 to clear every statistics counter
   * - 0x100 to 0x190
     - statistics
     - RO
     - 0
     - 32-bit counters that wrap (table below)

A commit to SEED_DATA2 is refused with SLVERR, and the seeds are unchanged,
unless LOOKUP_EN and UPDATE_EN are both 0 and ENGINE_BUSY is 0. The reset
value of the seed matrix is a fixed table, readable through the window.
In the rows whose bank bits are fixed (see "Key and hash") a commit ignores
the written bits 4:0, and the window reads back the fixed values.
SEED_ROW values 72 to 127 select no row. The data registers then read 0,
and a commit that is not refused is ignored with OKAY.
Changing a seed makes the table contents undefined until the next
initialisation, and the answers of lookups still in flight at the commit
are undefined as well.

Statistics counters
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - counts
   * - 0x100
     - lookups accepted
   * - 0x104
     - responses sent
   * - 0x108
     - responses matched by a route of length 16 or less
   * - 0x10C
     - responses matched by a route longer than 16
   * - 0x110
     - responses with the default next hop and no error
   * - 0x114
     - responses with the error flag
   * - 0x118
     - filter queries
   * - 0x11C
     - filter queries that were positive
   * - 0x120
     - hash-table probes by lookups
   * - 0x124
     - probes that found no match
   * - 0x128
     - cycles in which intake was held for the engine
   * - 0x12C
     - cycles with a request waiting and no free reorder slot or LKP_LIMIT
       reached
   * - 0x130
     - cycles with a request waiting and too few probe-work credits
   * - 0x134
     - cycles with a request waiting and too few filter credits
   * - 0x138
     - insert commands (commands are counted by opcode, whatever their
       status)
   * - 0x13C
     - delete commands
   * - 0x140
     - modify commands
   * - 0x144
     - other commands (clear entry and bad opcodes)
   * - 0x148 to 0x160
     - statuses OK, EXISTS, NOT_FOUND, TABLE_FULL, BAD_CMD, MEM_ERROR,
       ECC_ERROR, one counter each in that order
   * - 0x164
     - relocations made by inserts
   * - 0x168
     - longest relocation chain of one insert (maximum, not a sum)
   * - 0x16C
     - counter increments that saturated a counter at 15
   * - 0x170
     - corrected index errors
   * - 0x174
     - uncorrectable index errors
   * - 0x178
     - corrected hash-table errors
   * - 0x17C
     - uncorrectable hash-table errors
   * - 0x180
     - filter parity errors
   * - 0x184
     - counter memory error responses
   * - 0x188
     - lookups answered without a probe (no positive filter length)
   * - 0x18C
     - errors detected in the same cycle as another error of the same unit
       and therefore not logged
   * - 0x190
     - index entries rebuilt and rewritten by a repair

Error log
~~~~~~~~~

The error log is a 16-record FIFO. A record that arrives when it is full is
dropped, LOG_OVERFLOW counts it and ERR_STATUS bit LOG_OVERFLOW is set. The
index, the filter and the hash table each log at most one error a cycle.
Their further errors of the same cycle are not logged and are counted at
0x18C. A filter word whose error was not logged is still reported to the
engine for repair. Each record is two words.

.. list-table::
   :header-rows: 1

   * - word, bits
     - field
   * - 0, 7:0
     - ECC: bit 7 overall parity mismatch, bits 6:0 syndrome. Counter
       memory: the AXI response code in bits 1:0. Parity: 0
   * - 0, 19:16
     - memory: 0 index IPv4, 1 index IPv6, 2 filter, 3 hash table,
       4 counter memory
   * - 0, 23:20
     - kind: 1 corrected, 2 uncorrectable, 3 parity, 4 AXI read error,
       5 AXI write error
   * - 0, 27:24
     - agent: 0 lookup, 1 engine
   * - 1, 31:0
     - location. Index: the /16 in bits 15:0. Filter: bank in 4:0, word in
       16:5. Hash table: bank in 2:0, bucket in 16:3, way in 18:17.
       Counter memory: the byte address of the 32-byte beat, for a
       zeroing burst its first beat

Other bits of word 0 are 0. Every detected error sets its ERR_STATUS bit
and updates its statistics counter, whether logged or not.

Index entry repair
------------------

An index entry that reads with an uncorrectable error is rebuilt and
rewritten by the block, with no software action and no effect on lookups
beyond the error responses that the bad entry already causes. Index entries
and their check bits are described under Hashing and table formats.

* Until the entry is rewritten, every lookup in its family whose address
  falls under its /16 is answered with the error flag, sets ERR_STATUS bit
  IDX_UNCORR, counts at 0x174 and logs a record (memory index IPv4 or IPv6,
  kind uncorrectable, agent lookup, location the /16), as before.
* A lookup, a short-route walk or a mask update that reads the bad entry
  reports it for repair. A report that cannot be queued (four are queued
  already, or another entry was reported in the same cycle) is dropped, and
  the entry is reported again at its next read. An entry that is never read
  again is not repaired until it is read.
* The rebuilt entry has the short part of the longest installed route of
  length 16 or less in the family that covers the /16 (empty if there is
  none), and mask bit ``i`` set exactly when the length count of (family,
  /16, length ``17 + i``) is nonzero. It is written in one RAM write with
  fresh check bits, and statistics counter 0x190 counts it.
* A repair runs between commands, never inside one. While it runs,
  STATUS.ENGINE_BUSY is set and ``s_cmd_tready`` is low. Repairs and the
  rewrites of filter words with bad parity are background jobs: while a
  command is waiting, at most one background job runs before it is
  accepted, and the two kinds take turns when both are pending.
* A repair reads the length counts of its (family, /16): 2 beats for IPv4
  and 6 for IPv6, from ``LCNT_BASE + 256 * (family * 65536 + top16)``
  upward, single-beat reads as for commands, and it writes no counter. A
  read that returns SLVERR or DECERR sets MEM_ERR and STATUS.CNT_STALE,
  counts at 0x184 and logs a record (agent engine), and the entry is left
  bad. A length with no clean match and an uncorrectable hash-table entry in
  either candidate bucket also leaves the entry bad. A repair that left its
  entry bad is tried again 1,024 cycles later, and again after each further
  failure, until it succeeds or the table is initialised. Only one failed
  entry waits for its retry at a time; a further failed entry is repaired
  when it is read again.
* The engine's own reads of the entry during a repair are not logged and
  not counted at 0x174.
* Relative to lookups, the repair write is an on-chip write of the engine:
  it follows the fence rule of commands, and a lookup overlaps at most one
  command or repair write. A repair never changes the route table, so every
  answer stays one that the table gave before or after each command.

Repair time
~~~~~~~~~~~

With no command arriving, no other repair or parity rewrite waiting, no
error during the repair, and no command or repair write in the 1,024 cycles
before, an entry is rewritten at most ``T`` cycles after the first error
response for it leaves the block:

``T = 3 + (8 + W) + (2n + ceil(n/4) * (M + 1) + 3) + 17 * (18 + 2B) + 1 + (10 + 2W)``

``n`` is 2 for IPv4 and 6 for IPv6. ``M`` is the counter memory latency in
cycles, from the cycle of a read address handshake to the cycle of its data
handshake. ``W`` is the wait for an index RAM cycle that no lookup uses, 0
without lookups of the entry's family and /16 parity and at most
``19 + WRITE_SHARE`` under full lookup traffic to it. ``B`` is the wait for
a hash-table bank, at most 16. Without lookups and with M = 10, an IPv4
entry is rewritten within 346 cycles and an IPv6 entry within 365. A repair
or parity rewrite that runs first adds its own time.

Initialisation, enables and reset
---------------------------------

After reset the RAM contents are undefined, STATUS.INITIALISED is 0 and
both ``s_lkp_tready`` and ``s_cmd_tready`` stay low. Software writes any
seeds, sets FCNT_BASE and LCNT_BASE, and writes CTRL.INIT. The engine uses
both bases for every command, so they must not change until the next
initialisation.

STATUS.INIT_BUSY is set from the cycle after ``bvalid`` of the INIT write
rises, and lookup and command intake stop in that cycle. Initialisation
waits for the current command to finish and for every accepted lookup to
have its answer. Responses held back by ``m_rsp_tready`` may leave during
or after the initialisation. It then writes every index entry, filter word
and hash-table entry to its empty value and, unless INIT_SKIP_CNT is set,
zeroes both counter regions with write bursts. INIT_BUSY clears and
INITIALISED is set at the end. The route table is then empty.

``s_lkp_tready`` can be high only while LOOKUP_EN and INITIALISED are set
and INIT_BUSY is clear, and ``s_cmd_tready`` only while UPDATE_EN and
INITIALISED are set and INIT_BUSY is clear. A CTRL write of LOOKUP_EN or
UPDATE_EN takes effect on ``s_lkp_tready`` or ``s_cmd_tready`` from the
cycle in which ``bvalid`` of its response rises. Lookups in flight when
LOOKUP_EN is cleared complete normally. Clearing UPDATE_EN lets the running
command finish and return its status.

The block has one clock domain. Asserting ``rst_n`` resets all control
state at once, without waiting for a clock. Every ``tready``, ``awready``,
``wready``, ``arready`` and every ``valid`` output goes low, and every
transfer in flight is lost: lookups without a response, a command without a
status, AXI4 transactions to the counter memory and an AXI4-Lite access. The
counter memory's interconnect must be reset with the block. The release of
``rst_n`` is synchronized with two flops, so the AXI4-Lite port accepts its
first transfer on the third rising edge after ``rst_n`` rises at the
earliest. An AXI4-Lite access presented in the first cycle after reset is
held, then accepted and completed normally. Lookup and command transfers
presented then are not accepted until the table is initialised and enabled.
Registers, statistics and the seed matrix return to their reset values. The
RAMs keep their contents, but the table is undefined until initialised.

Counter memory
--------------

The engine owns two regions in external memory. Filter counters are one
256-bit beat per filter word, at ``FCNT_BASE + 32 * (bank * WORDS + word)``
where WORDS is ``2^BF_WORD_AW`` (4,096 in the full configuration). Bits ``4j+3:4j`` of the beat
are the counter of bit ``j`` of the filter word. A route adds one to the
counter of each distinct bit position among its six, so a repeated position
counts once. Counters saturate at 15: an
increment at 15 leaves 15 and is counted as a saturation (statistics 0x16C,
ERR_STATUS bit CNT_SAT), and a decrement at 15 leaves 15. Length counts are
32-bit counts of the routes installed per family, /16 and length 17 to 64,
at ``LCNT_BASE + 4 * ((family * 65536 + top16) * 64 + (L - 17))``, 32 MiB in
all. ``top16`` is bits 63:48 of the key-form prefix. A decrement at 0
leaves 0, and an increment at 0xFFFFFFFF leaves 0xFFFFFFFF.

The master uses ID 0, INCR bursts of 32-byte beats (``awsize`` and
``arsize`` 5), single beats for counters and bursts of up to 128 beats that
never cross 4 KiB for zeroing. A filter-counter write has every strobe set,
a length-count write only the strobes of its 4 bytes, and a zeroing burst
has zero data with every strobe set. A read is never issued while a write
to the same beat is waiting for its response. Each beat a command changes
is read once and written once. The counter memory must
accept at least one outstanding read and one outstanding write.

Hashing and table formats
-------------------------

Tests need these formats to compute which routes collide, to load a table
directly into the RAMs and to inject errors. They are not needed to use the
block.

Key and hash
~~~~~~~~~~~~

The hash key of a route or of a lookup at a candidate length ``L`` is 72
bits: bit 71 the family, bits 70:64 the length, bits 63:0 the key-form
prefix with every bit below the length cleared. The hash is H3 over the seed
matrix: hash bit ``j`` is the XOR over every set key bit ``i`` of bit ``j``
of seed row ``i``. The 87 hash bits are used as follows.

.. list-table::
   :header-rows: 1

   * - bits
     - use
   * - 4:0
     - filter bank
   * - 16:5
     - filter word (the low BF_WORD_AW bits are used)
   * - 52:17
     - six 6-bit bit positions in the word, bits 22:17 first; repeats are
       allowed
   * - 55:53
     - hash-table bank A
   * - 69:56
     - bucket in bank A (low HT_BUCKET_AW bits)
   * - 72:70
     - bank offset; 0 is read as 1. Bank B is bank A XOR the offset
   * - 86:73
     - bucket in bank B (low HT_BUCKET_AW bits)

The filter-bank bits (hash bits 4:0) of most seed rows are fixed, so that
the bank of a key depends only on its family, its top 21 prefix bits (as far
as its length keeps them) and its length. The other bits of every row are
programmed.

.. list-table::
   :header-rows: 1

   * - seed rows
     - key bits
     - bits 4:0 of the row
   * - 0 to 42
     - prefix bits 21 to 63 (key bits 42:0)
     - 0
   * - 43 to 47
     - prefix bits 16 to 20 (key bits 47:43)
     - programmed
   * - 48 to 63
     - prefix bits 0 to 15 (``top16``, key bits 63:48)
     - programmed
   * - 64 to 68
     - length bits 0 to 4
     - row ``64 + i`` holds ``1 << i``
   * - 69
     - length bit 5
     - 16 (``5'b10000``)
   * - 70
     - length bit 6
     - 5 (``5'b00101``)
   * - 71
     - family
     - programmed

The filter bank of a key of length ``L`` from 16 to 64 is therefore
``T XOR f(L)``. ``T`` is the XOR of bits 4:0 of row 71 (when the family is
IPv6) and of the rows 43 to 63 of the set key bits, where the key has every
prefix bit from ``L`` on cleared, so ``T`` is the same for every length of
21 or more. ``f(L)`` is ``L[4:0] XOR (L[5] ? 16 : 0) XOR (L[6] ? 5 : 0)``.
Routes of one family, length and top ``min(L, 21)`` prefix bits are all in
one bank. Of the lengths 17 to 64, only the pairs ``L`` and ``L + 16`` for
``L`` from 17 to 31, and 53 with 64, have the same ``f(L)``.

Where things are stored
~~~~~~~~~~~~~~~~~~~~~~~

Every route is stored once in the hash table, in one of the four ways of
bucket A in bank A or of bucket B in bank B. A route of length 16 or less
is also expanded into the index. A route longer than 16 also sets the six
bits of its filter word and the mask bit of its length in the index entry
of its /16.

Both RAM kinds carry check bits. SECDED is an extended Hamming code. For
``K`` data bits, ``r`` is the smallest number with ``2^r >= K + r + 1``.
Codeword positions 1 to ``K + r`` hold check bit ``c_j`` at position
``2^j`` and the data bits, in increasing data bit order, at the other
positions. ``c_j`` is the XOR of the data bits whose position has bit ``j``
set. The stored check field is ``{p, c_(r-1), ..., c_0}``, where ``p`` is
the XOR of every data bit and every ``c_j``. The RAM word is
``{check, data}``.

.. list-table::
   :header-rows: 1

   * - RAM word
     - data bits
     - check bits
     - data layout
   * - hash-table entry
     - 88
     - 8
     - bit 0 valid, bit 1 family, bits 66:2 marker, bits 86:67 next hop,
       bit 87 spare (0)
   * - index entry, IPv4
     - 42
     - 7
     - bit 0 short valid, bits 5:1 short length, bits 25:6 short next hop,
       bits 41:26 mask (bit ``i`` for length ``17 + i``)
   * - index entry, IPv6
     - 74
     - 8
     - as IPv4 with the mask in bits 73:26
   * - filter word
     - 64
     - 1
     - bit 64 is the even parity bit, the XOR of bits 63:0

The marker encodes prefix and length in 65 bits: bit ``64 - i`` is prefix
bit ``i`` for ``i < L``, bit ``64 - L`` is 1 and the bits below are 0. An
empty hash-table entry has every data bit 0. An empty index entry has every
data bit 0. An empty filter word is 0 with parity 0.

An index entry holds the best route of length 16 or less covering its /16
(short valid, length and next hop) and the mask of lengths above 16 present
under the /16. A mask bit is set whenever the length count of that family,
/16 and length is nonzero. After a counter memory error it may also be set
with a count of 0.

Testbench access to the RAMs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In simulation every RAM is the array ``g_model.mem`` of a ``jl_ram_sp``
instance (for example ``u_prb.g_bank[b].g_way[w].u_ram.g_model.mem``),
indexed by RAM address, holding the RAM word above. Relative to ``jl_top``:

.. list-table::
   :header-rows: 1

   * - RAM
     - instance
     - address
   * - index, family ``f``, even or odd /16 ``h``
     - ``u_idx.u_ram_v4_0``, ``u_idx.u_ram_v4_1``, ``u_idx.u_ram_v6_0``,
       ``u_idx.u_ram_v6_1`` (last digit ``h``)
     - ``top16 >> 1``
   * - filter bank ``b``
     - ``u_bf.g_bank[b].u_ram``
     - word
   * - hash table bank ``b``, way ``w``
     - ``u_prb.g_bank[b].g_way[w].u_ram``
     - bucket

Sizes and parameters
--------------------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``IDX_AW``
     - 16
     - index entries per family are ``2^IDX_AW``. Only 16 gives the
       behaviour above; smaller values are for layout trials
   * - ``BF_WORD_AW``
     - 12
     - filter words per bank are ``2^BF_WORD_AW``
   * - ``HT_BUCKET_AW``
     - 14
     - buckets per hash-table bank are ``2^HT_BUCKET_AW``

The hash table holds ``8 * 4 * 2^HT_BUCKET_AW`` entries, 524,288 by
default. Inserts are expected to succeed up to 90% of that.

Performance
-----------

With lookups enabled, intake accepts one request per cycle in the steady
state. It stalls only when LKP_LIMIT lookups are in flight, when the
probe-work credits run short, when the filter stage is short of credits,
for the one cycle refused after a PROBE_POOL write that changes the pool
(counted at 0x130), or for a cycle that the engine holds, at most one in
every WRITE_SHARE cycles. A response whose handshake is in cycle ``h``
frees its place, and a lookup can take it in ``h + 2``. A write to
LKP_LIMIT applies to intake from the cycle after the one in which
``bvalid`` of its response rises. A lookup that reaches the hash table
completes within 1,024 cycles of its acceptance when the response channel
is ready.

The filter stage has 512 query credits, one per queued filter query, and 64
entry credits, one per group of sixteen queried lengths of a lookup in
flight. A request is accepted only when at least 48 query credits and 3
entry credits are free. An IPv4 lookup then holds 16 query credits and 1
entry credit, and an IPv6 lookup 48 and 3. The credits it does not use are
free again six cycles after acceptance, and the rest come back as its
queries are sent to the filter banks and as it leaves the filter stage. For
example, an IPv6 lookup with 20 queried lengths gives back 28 query credits
and 1 entry credit after six cycles, 20 query credits as its queries go out
and 2 entry credits when its answers are complete. Intake therefore stalls
on filter credits only when many queries wait for busy filter banks or many
lookups of many lengths are in flight, and each such cycle is counted at
0x134.

Probe-work credits, PROBE_POOL of them, bound the hash-table probes that can
be queued ahead of a lookup. A request is accepted only when at least 48 are
free. An IPv4 lookup then holds 16 and an IPv6 lookup 48, one for each
length it could probe. Those for lengths that its index entry does not list
are free again seven cycles after acceptance, one comes back for each
queried length that tests negative in the filter, and the rest come back as
the lookup probes and when it ends. Each cycle refused for them is counted
at 0x130.

Unloaded latencies are counted from the acceptance cycle (``s_lkp_tvalid``
and ``s_lkp_tready`` both high) to the first cycle of ``m_rsp_tvalid``, with
the response channel ready and no other traffic or engine activity.

.. list-table::
   :header-rows: 1

   * - lookup
     - cycles
   * - no queried length (index entry without a mask bit of its family)
     - 7
   * - queried lengths, none positive in the filter
     - 10
   * - one probe
     - 15
   * - two probes
     - 18
   * - three probes
     - 21

A lookup with two or more filter queries in one filter bank takes one
cycle more for each further query in the bank that holds the most of them.
A lookup with two queries in each of two banks therefore takes one cycle
more, not two. Up to four positive filter answers of a cycle pass at once,
so a lookup whose positive answers arrive in one cycle takes one cycle more
for each further group of four or fewer. An IPv4 lookup with one probe
takes 15 cycles with 3 or 4 positive lengths, 16 with 5 to 8 and 17 with 9
to 12. A probe that reads an entry with a nonzero syndrome adds one cycle.

A lookup borrows the filter answers of the lookup accepted just before it
(its leader) when both have the same family and the same non-empty set of
queried lengths, their prefixes agree down to the longest of those
lengths, and the engine made no on-chip write from the leader's acceptance
to the lookup's own, both cycles included, however far apart they are. A
check of an index entry for repair counts as such a write. A lookup that
borrows and whose leader has been answered takes two cycles less than the
table above gives (8, 13, 16 and 19). Statistics 0x118 and 0x11C count
for it the queried lengths and positive answers of its leader.
