// probe-work credits of the filter stage met by positive and negative answers, parity errors, pool writes and reset

// A request is accepted only with 48 probe-work credits free, and a lookup
// holds its whole reservation (16 or 48) until its unlisted lengths come
// back seven cycles after acceptance, so the lookups accepted in the six
// cycles before an acceptance leave at least 48 of the pool to it.
localparam int POOL_HOLD = 7;
localparam int POOL_MIN = 48;
localparam int POOL_MAX = 512;

// The checked pool is raised as soon as a write starts and lowered only once
// it has reached intake.
localparam int POOL_SETTLE = 8;

int pool_allowed = POOL_MAX;
bit pool_watch = 0;
int pool_window[POOL_HOLD];
int pool_peak = 0;
longint pool_over = 0;

function automatic int pool_effective(int value);
  return value > POOL_MAX ? POOL_MAX : value < POOL_MIN ? POOL_MIN : value;
endfunction

always @(posedge clk) begin
  automatic bit accept = rst_n && s_lkp_tvalid && s_lkp_tready;
  automatic int held = 0;
  for (int i = POOL_HOLD - 1; i > 0; i--) pool_window[i] = pool_window[i-1];
  pool_window[0] = accept ? (s_lkp_tdata[144] ? 48 : 16) : 0;
  if (!rst_n) foreach (pool_window[i]) pool_window[i] = 0;
  for (int i = 1; i < POOL_HOLD; i++) held += pool_window[i];
  if (pool_watch && accept && held + POOL_MIN > pool_peak) pool_peak = held + POOL_MIN;
  if (pool_watch && accept && held + POOL_MIN > pool_allowed) begin
    pool_over++;
    tb_fail($sformatf("cycle %0d: lookup accepted with %0d probe-work credits reserved in the %0d cycles before, pool %0d",
                      cycle, held, POOL_HOLD - 1, pool_allowed));
  end
end

// write PROBE_POOL with lookups stopped and drained, as the register allows
task automatic pool_set(input int value);
  bit [31:0] ctrl, stored;
  csr_read(R_CTRL, ctrl);
  csr_write(R_CTRL, ctrl & ~CTRL_LOOKUP_EN);
  drain();
  csr_write(R_PROBE_POOL, value);
  csr_read(R_PROBE_POOL, stored);
  if (stored != (value > POOL_MAX ? POOL_MAX : value))
    tb_fail($sformatf("PROBE_POOL written %0d reads %0d", value, stored));
  pool_allowed = pool_effective(value);
  csr_write(R_CTRL, ctrl);
endtask

// An IPv6 /16 with no route and every length of its mask set, and keys
// under it positive at every length (hot) or at a few lengths (mixed).
bit [15:0] credit_top;
bit [63:0] credit_hot[$];
bit [63:0] credit_mixed[$];
int credit_forced[$];

task automatic credit_setup(input int hot, input int mixed, input int routes);
  bit [63:0] none[$];
  int id;
  credit_hot.delete();
  credit_mixed.delete();
  credit_forced.delete();
  empty_top(1, credit_top);
  for (int i = 0; i < hot; i++) credit_hot.push_back({credit_top, 16'($urandom), 32'($urandom)});
  for (int i = 0; i < mixed; i++) credit_mixed.push_back({credit_top, 16'($urandom), 32'($urandom)});

  // routes under some mixed keys go in by command before the backdoor writes
  for (int i = 0; i < routes && i < mixed; i++) begin
    int length = $urandom_range(17, 64);
    post_cmd(OP_INSERT, 1, length, credit_mixed[i] & length_mask(length), random_next_hop(), id);
  end
  wait_cmds();

  force_positive(1, credit_top, none);
  force_positive(1, credit_top, credit_hot);
  foreach (credit_mixed[i]) begin
    bit [47:0] lengths = '0;
    repeat ($urandom_range(2, 12)) lengths[$urandom_range(47)] = 1'b1;
    for (int j = 0; j < 48; j++) if (lengths[j]) make_positive(1, credit_mixed[i], 17 + j);
    credit_forced.push_back($countones(lengths));
  end
endtask

function automatic void credit_push(bit [63:0] key);
  lookup_req_t req;
  req.family = 1;
  req.address = key_address(1, key);
  req.id = directed_next++;
  directed_q.push_back(req);
endfunction

// Every hot lookup gives 48 positive answers, and the mixed lookups between
// them give mostly negative ones, which return their credits while the hot
// answers still wait to be written.
task automatic credit_pending_round(input int rounds, input string what);
  bit [31:0] queries, positives;
  longint first = lookups_accepted;
  longint least = 0;
  int n = credit_mixed.size();
  stat_clear();
  for (int r = 0; r < rounds; r++)
    foreach (credit_hot[i]) begin
      credit_push(credit_hot[i]);
      credit_push(credit_mixed[i%n]);
      credit_push(credit_mixed[(i+7)%n]);
      least += 48 + credit_forced[i%n] + credit_forced[(i+7)%n];
    end
  drain();
  stat_read('h18, queries);
  stat_read('h1C, positives);
  $display("filter credit: %s, %0d lookups, %0d queries, %0d positive (at least %0d)", what,
           lookups_accepted - first, queries, positives, least);
  if (queries != 48 * (lookups_accepted - first))
    tb_fail($sformatf("%s: %0d filter queries counted for %0d lookups of 48 lengths", what, queries,
                      lookups_accepted - first));
  if (positives < least || positives > queries)
    tb_fail($sformatf("%s: %0d positive queries counted, at least %0d forced and %0d queries", what, positives,
                      least, queries));
endtask

task automatic t_filter_credit();
  int rounds = 4;
  void'($value$plusargs("ROUNDS=%d", rounds));
  init_table(1);
  sts_stall_percent = 0;
  csr_write(R_LKP_LIMIT, 128);
  credit_setup(32, 32, 12);

  rsp_stall_percent = 0;
  credit_pending_round(rounds, "hot and mixed lookups, response port open");
  rsp_stall_percent = 30;
  credit_pending_round(rounds, "hot and mixed lookups, response port stalled");

  // the same at the smallest pool, where one lost credit stops intake
  rsp_stall_percent = 0;
  pool_set(POOL_MIN);
  pool_peak = 0;
  pool_watch = 1;
  credit_pending_round(1, "hot and mixed lookups, pool 48");
  pool_watch = 0;
  pool_set(POOL_MAX);
  csr_write(R_LKP_LIMIT, 24);
endtask
