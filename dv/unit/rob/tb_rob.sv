// Reorder buffer unit test against a slot-level model
`timescale 1ns / 1ps
module tb;

  localparam SLOTS = 128;
  localparam PHASES = 4;
  localparam LOOKUPS_PER_PHASE = 6000;
  localparam [1:0] KIND_DEFAULT = 2'd0;
  localparam [1:0] KIND_MATCH = 2'd1;
  localparam [1:0] KIND_ERROR = 2'd2;

  // result ports: the filter stage's even and odd ports, then the two lanes
  localparam PORTS = 4;

  // slot states of the model
  localparam [1:0] S_FREE = 2'd0;
  localparam [1:0] S_WAIT = 2'd1;
  localparam [1:0] S_FILLED = 2'd2;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;

  logic         req_rob_alloc_valid;
  logic [  6:0] req_rob_alloc_slot;
  logic [ 15:0] req_rob_alloc_tag;
  logic         req_rob_alloc_family;
  logic         res_valid            [PORTS];
  logic [  6:0] res_slot             [PORTS];
  logic [  1:0] res_kind             [PORTS];
  logic [ 19:0] res_nh               [PORTS];
  logic [  6:0] res_len              [PORTS];
  logic [ 19:0] default_v4;
  logic [ 19:0] default_v6;
  logic         m_rsp_tvalid;
  logic         m_rsp_tready;
  logic [ 47:0] m_rsp_tdata;
  logic         rob_req_free_valid;
  logic [  6:0] rob_prb_head;
  logic [127:0] rob_upd_pending;
  logic         rob_stat_rsp;
  logic [  1:0] rob_stat_kind;
  logic         rob_stat_long;

  jl_rob dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .req_rob_alloc_valid (req_rob_alloc_valid),
      .req_rob_alloc_slot  (req_rob_alloc_slot),
      .req_rob_alloc_tag   (req_rob_alloc_tag),
      .req_rob_alloc_family(req_rob_alloc_family),
      .bf_rob0_valid       (res_valid[0]),
      .bf_rob0_slot        (res_slot[0]),
      .bf_rob0_kind        (res_kind[0]),
      .bf_rob0_nh          (res_nh[0]),
      .bf_rob0_len         (res_len[0]),
      .bf_rob1_valid       (res_valid[1]),
      .bf_rob1_slot        (res_slot[1]),
      .bf_rob1_kind        (res_kind[1]),
      .bf_rob1_nh          (res_nh[1]),
      .bf_rob1_len         (res_len[1]),
      .prb_rob0_valid      (res_valid[2]),
      .prb_rob0_slot       (res_slot[2]),
      .prb_rob0_kind       (res_kind[2]),
      .prb_rob0_nh         (res_nh[2]),
      .prb_rob0_len        (res_len[2]),
      .prb_rob1_valid      (res_valid[3]),
      .prb_rob1_slot       (res_slot[3]),
      .prb_rob1_kind       (res_kind[3]),
      .prb_rob1_nh         (res_nh[3]),
      .prb_rob1_len        (res_len[3]),
      .csr_default_nh_v4   (default_v4),
      .csr_default_nh_v6   (default_v6),
      .m_rsp_tvalid        (m_rsp_tvalid),
      .m_rsp_tready        (m_rsp_tready),
      .m_rsp_tdata         (m_rsp_tdata),
      .rob_req_free_valid  (rob_req_free_valid),
      .rob_prb_head        (rob_prb_head),
      .rob_upd_pending     (rob_upd_pending),
      .rob_stat_rsp        (rob_stat_rsp),
      .rob_stat_kind       (rob_stat_kind),
      .rob_stat_long       (rob_stat_long)
  );

  // model
  logic [1:0] m_state[SLOTS];
  logic [15:0] m_tag[SLOTS];
  logic m_family[SLOTS];
  logic [1:0] m_kind[SLOTS];
  logic [19:0] m_nh[SLOTS];
  logic [6:0] m_len[SLOTS];
  int m_due[SLOTS];

  int cycle;
  int errors;
  int credits;
  int alloc_seq;
  int rsp_seq;
  int alloc_limit;
  int responses;
  int checked;
  int frees;
  int stat_pulses;
  int ready_pct;
  int alloc_pct;
  int result_pct;
  int max_delay;
  bit draining;
  bit head_due;
  int head_bypasses;
  int head_port_bypasses[PORTS];
  int pair_wait;
  int pair_target;
  int pairs;
  int filter_pairs[2];
  int four_port_cycles;
  logic [47:0] last_data;
  logic last_stalled;
  logic [1:0] stat_kind_q[$];
  logic stat_long_q[$];
  int kinds_seen[3];

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic logic [47:0] expected_rsp(input int s);
    logic [47:0] d;
    d = '0;
    d[15:0] = m_tag[s];
    d[46] = m_family[s];
    if (m_kind[s] == KIND_MATCH) begin
      d[35:16] = m_nh[s];
      d[42:36] = m_len[s];
      d[43] = 1'b1;
    end else begin
      d[35:16] = m_family[s] ? default_v6 : default_v4;
      d[44] = 1'b1;
      d[45] = (m_kind[s] == KIND_ERROR);
    end
    return d;
  endfunction

  // responses, credits and statistics at the clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (last_stalled && !(m_rsp_tvalid && m_rsp_tdata == last_data)) begin
        fail("response changed under backpressure");
      end
      last_stalled = m_rsp_tvalid && !m_rsp_tready;
      last_data = m_rsp_tdata;

      if (rob_req_free_valid) begin
        frees++;
        credits++;
      end
      if (rob_stat_rsp) begin
        stat_pulses++;
        if (stat_kind_q.size() == 0) begin
          fail("statistics pulse without a response");
        end else begin
          if (rob_stat_kind != stat_kind_q[0] || rob_stat_long != stat_long_q[0]) begin
            fail($sformatf(
                 "statistics kind %0d long %0d, expected %0d %0d",
                 rob_stat_kind,
                 rob_stat_long,
                 stat_kind_q[0],
                 stat_long_q[0]
                 ));
          end
          void'(stat_kind_q.pop_front());
          void'(stat_long_q.pop_front());
        end
      end

      if (m_rsp_tvalid && m_rsp_tready) begin
        int so;
        so = rsp_seq % SLOTS;
        if (m_state[so] != S_FILLED) begin
          fail($sformatf("response for slot %0d in state %0d", so, m_state[so]));
        end else if (m_rsp_tdata !== expected_rsp(so)) begin
          fail($sformatf("slot %0d response %h, expected %h", so, m_rsp_tdata, expected_rsp(so)));
        end
        stat_kind_q.push_back(m_kind[so]);
        stat_long_q.push_back(m_kind[so] == KIND_MATCH && m_len[so] > 16);
        kinds_seen[m_kind[so]]++;
        m_state[so] = S_FREE;
        rsp_seq++;
        responses++;
      end
    end
  end

  // checks of registered state and new stimulus, away from the edge
  always @(negedge clk) begin
    if (rst_n) begin
      int distance;
      int outstanding;
      int head_slot;
      int order[PORTS];
      int candidates[$];
      bit used[$];

      // head bypass
      // A head result written while the output is empty is on m_rsp in the
      // next cycle, because it goes to the skid buffer as it arrives.
      if (head_due) begin
        head_bypasses++;
        if (!m_rsp_tvalid) fail("head result was not forwarded in the cycle it arrived");
      end
      head_due = 1'b0;

      // head pair
      // With the head and the slot after it arriving together at an empty
      // output, the head pointer moves on in both of the next two cycles,
      // whatever m_rsp_tready does.
      if (pair_wait == 1 && rob_prb_head != 7'(pair_target)) begin
        fail($sformatf(
             "head %0d two cycles after a head pair, expected %0d", rob_prb_head, pair_target));
      end
      if (pair_wait > 0) pair_wait--;

      // pending vector
      for (int i = 0; i < SLOTS; i++) begin
        if (rob_upd_pending[i] !== (m_state[i] == S_WAIT)) begin
          fail($sformatf("pending[%0d] is %b, model state %0d", i, rob_upd_pending[i], m_state[i]));
        end
      end

      // head: the next slot to leave the store, at most two ahead of the output
      outstanding = alloc_seq - rsp_seq;
      distance = (rob_prb_head - rsp_seq) & (SLOTS - 1);
      if (distance > 2 || distance > outstanding) begin
        fail($sformatf("head %0d, oldest outstanding %0d", rob_prb_head, rsp_seq % SLOTS));
      end
      for (int d = 0; d < distance; d++) begin
        if (m_state[(rsp_seq+d)%SLOTS] != S_FILLED) begin
          fail("head passed an unfilled slot");
        end
      end

      // allocation
      req_rob_alloc_valid  = 1'b0;
      req_rob_alloc_slot   = 'x;
      req_rob_alloc_tag    = 'x;
      req_rob_alloc_family = 'x;
      if (credits > 0 && alloc_seq < alloc_limit && $urandom_range(99) < alloc_pct) begin
        int sa;
        sa = alloc_seq % SLOTS;
        m_state[sa] = S_WAIT;
        m_tag[sa] = alloc_seq[15:0];
        m_family[sa] = $urandom_range(1);
        m_due[sa] = cycle + 1 + $urandom_range(max_delay);
        case ($urandom_range(
            9
        ))
          0, 1, 2: m_kind[sa] = KIND_DEFAULT;
          3: m_kind[sa] = KIND_ERROR;
          default: m_kind[sa] = KIND_MATCH;
        endcase
        m_nh[sa] = $urandom;
        m_len[sa] = $urandom_range(m_family[sa] ? 64 : 32);
        req_rob_alloc_valid = 1'b1;
        req_rob_alloc_slot = sa[6:0];
        req_rob_alloc_tag = m_tag[sa];
        req_rob_alloc_family = m_family[sa];
        credits--;
        alloc_seq++;
      end

      // results
      // Up to four distinct due slots, the filter ports by slot parity and the
      // lanes on any slot. In half the cycles the filter ports take the oldest
      // due slots, as the filter stage releases the head and the lookup after
      // it, and the lanes the next ones.
      for (int p = 0; p < PORTS; p++) begin
        res_valid[p] = 1'b0;
        res_slot[p]  = 'x;
        res_kind[p]  = 'x;
        res_nh[p]    = 'x;
        res_len[p]   = 'x;
      end
      candidates.delete();
      used.delete();
      for (int d = 0; d < SLOTS; d++) begin
        int c;
        c = (rsp_seq + d) % SLOTS;
        if (m_state[c] == S_WAIT && m_due[c] <= cycle) begin
          candidates.push_back(c);
          used.push_back(1'b0);
        end
      end
      order = '{0, 1, 2, 3};
      if ($urandom_range(1)) begin
        candidates.shuffle();
        order.shuffle();
      end
      for (int k = 0; k < PORTS; k++) begin
        int p;
        p = order[k];
        if ($urandom_range(99) < result_pct) begin
          for (int j = 0; j < candidates.size(); j++) begin
            if (!used[j] && (p >= 2 || candidates[j] % 2 == p)) begin
              int sr;
              sr = candidates[j];
              used[j] = 1'b1;
              m_state[sr] = S_FILLED;
              res_valid[p] = 1'b1;
              res_slot[p] = sr[6:0];
              res_kind[p] = m_kind[sr];
              // don't-care fields of default and error results carry junk
              res_nh[p] = (m_kind[sr] == KIND_MATCH) ? m_nh[sr] : 20'($urandom);
              res_len[p] = (m_kind[sr] == KIND_MATCH) ? m_len[sr] : 7'($urandom);
              break;
            end
          end
        end
      end
      if (res_valid[0] && res_valid[1] && res_valid[2] && res_valid[3]) four_port_cycles++;

      // head results at an empty output, and the slot after the head with them
      head_slot = rsp_seq % SLOTS;
      for (int p = 0; p < PORTS; p++) begin
        if (res_valid[p] && res_slot[p] == 7'(head_slot) && !m_rsp_tvalid) begin
          head_due = 1'b1;
          head_port_bypasses[p]++;
        end
      end
      if (head_due) begin
        for (int p = 0; p < PORTS; p++) begin
          if (res_valid[p] && res_slot[p] == 7'(head_slot + 1)) begin
            pairs++;
            pair_wait   = 2;
            pair_target = (head_slot + 2) % SLOTS;
            if (p < 2 && res_valid[1-p] && res_slot[1-p] == 7'(head_slot))
              filter_pairs[head_slot%2]++;
          end
        end
      end

      m_rsp_tready = draining || ($urandom_range(99) < ready_pct);
    end
  end

  task automatic drain();
    draining = 1'b1;
    result_pct = 100;
    alloc_limit = alloc_seq;
    while (rsp_seq != alloc_seq) @(posedge clk);
    repeat (4) @(posedge clk);
    draining = 1'b0;
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    credits = SLOTS;
    alloc_seq = 0;
    rsp_seq = 0;
    responses = 0;
    frees = 0;
    stat_pulses = 0;
    draining = 1'b0;
    last_stalled = 1'b0;
    head_due = 1'b0;
    head_bypasses = 0;
    head_port_bypasses = '{0, 0, 0, 0};
    pair_wait = 0;
    pairs = 0;
    filter_pairs = '{0, 0};
    four_port_cycles = 0;
    for (int i = 0; i < SLOTS; i++) m_state[i] = S_FREE;
    req_rob_alloc_valid = 1'b0;
    for (int p = 0; p < PORTS; p++) res_valid[p] = 1'b0;
    m_rsp_tready = 1'b0;
    default_v4   = 20'h12345;
    default_v6   = 20'hABCDE;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int phase = 0; phase < PHASES; phase++) begin
      case (phase)
        0: begin  // full rate, ready always
          ready_pct  = 100;
          alloc_pct  = 100;
          result_pct = 100;
          max_delay  = 40;
        end
        1: begin  // heavy backpressure, slots run out
          ready_pct  = 30;
          alloc_pct  = 100;
          result_pct = 90;
          max_delay  = 200;
        end
        2: begin  // sparse traffic, idle ports
          ready_pct  = 80;
          alloc_pct  = 30;
          result_pct = 40;
          max_delay  = 10;
        end
        default: begin  // long result spread
          ready_pct  = 90;
          alloc_pct  = 90;
          result_pct = 100;
          max_delay  = 600;
        end
      endcase
      alloc_limit = alloc_seq + LOOKUPS_PER_PHASE;
      while (alloc_seq < alloc_limit) @(posedge clk);
      drain();
      @(negedge clk);
      default_v4 = $urandom;
      default_v6 = $urandom;
    end

    if (responses != alloc_seq) fail("responses lost");
    if (frees != responses) fail($sformatf("%0d credits for %0d responses", frees, responses));
    if (stat_pulses != responses) fail("statistics count differs");
    checked = responses;

    // reset in mid-traffic: everything in flight is dropped and the buffer starts empty
    ready_pct = 50;
    alloc_pct = 100;
    result_pct = 80;
    max_delay = 60;
    alloc_limit = alloc_seq + 100000;
    repeat (400 + $urandom_range(100)) @(posedge clk);
    #3 rst_n = 1'b0;
    #1;
    if (m_rsp_tvalid !== 1'b0 || rob_upd_pending !== '0 || rob_req_free_valid !== 1'b0 ||
        rob_prb_head !== '0 || rob_stat_rsp !== 1'b0) begin
      fail("state left after reset");
    end
    req_rob_alloc_valid = 1'b0;
    for (int p = 0; p < PORTS; p++) res_valid[p] = 1'b0;
    for (int i = 0; i < SLOTS; i++) m_state[i] = S_FREE;
    credits = SLOTS;
    alloc_seq = 0;
    rsp_seq = 0;
    responses = 0;
    frees = 0;
    stat_pulses = 0;
    stat_kind_q.delete();
    stat_long_q.delete();
    last_stalled = 1'b0;
    head_due = 1'b0;
    pair_wait = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    alloc_limit = 3000;
    while (alloc_seq < alloc_limit) @(posedge clk);
    drain();

    if (responses != alloc_seq) fail("responses lost");
    if (frees != responses) fail($sformatf("%0d credits for %0d responses", frees, responses));
    if (stat_pulses != responses) fail("statistics count differs");
    if (kinds_seen[0] == 0 || kinds_seen[1] == 0 || kinds_seen[2] == 0)
      fail("a result kind was never seen");
    if (head_bypasses == 0) fail("no head result arrived at an empty output");
    // every port reaches the output in one cycle
    for (int p = 0; p < PORTS; p++) begin
      if (head_port_bypasses[p] == 0) fail($sformatf("port %0d never delivered a head result", p));
    end
    if (four_port_cycles == 0) fail("no cycle had results on all four ports");
    if (filter_pairs[0] == 0 || filter_pairs[1] == 0)
      fail("the filter ports never brought a head pair of each parity");
    $display("head results forwarded in one cycle: bf0 %0d, bf1 %0d, lane 0 %0d, lane 1 %0d",
             head_port_bypasses[0], head_port_bypasses[1], head_port_bypasses[2],
             head_port_bypasses[3]);
    $display("head pairs %0d (filter ports, even head %0d, odd head %0d), four-port cycles %0d",
             pairs, filter_pairs[0], filter_pairs[1], four_port_cycles);

    if (errors == 0) begin
      $display("tb_rob: %0d responses checked", checked + responses);
      $display("PASS");
    end else begin
      $fatal(1, "tb_rob: %0d errors", errors);
    end
    $finish;
  end

  // throughput: with every result present and ready high, one response a cycle
  int run_len;
  int best_run;
  always @(posedge clk) begin
    if (m_rsp_tvalid && m_rsp_tready) begin
      run_len++;
      if (run_len > best_run) best_run = run_len;
    end else begin
      run_len = 0;
    end
  end

  final begin
    if (best_run < 64) $error("longest back-to-back response run was %0d", best_run);
  end

  initial begin
    #50ms;
    $fatal(1, "timeout");
  end

endmodule
