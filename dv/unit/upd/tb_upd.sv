// Update engine unit testbench
`timescale 1ns / 1ps
module tb;

  localparam BF_WORD_AW = 4;
  localparam HT_BUCKET_AW = 2;
  localparam NBUCKET = 1 << HT_BUCKET_AW;
  localparam NWORD = 1 << BF_WORD_AW;
  localparam [31:0] FCNT_BASE = 32'h0001_0020;
  localparam [31:0] LCNT_BASE = 32'h0400_0100;
  localparam int FCNT_BEATS = 32 * NWORD;
  localparam int LCNT_BEATS = 1 << 20;
  localparam longint WATCHDOG = 64'd20_000_000;

  localparam [3:0] OP_INS = 1, OP_DEL = 2, OP_MOD = 3, OP_CLR = 4;
  localparam [3:0] ST_OK = 0, ST_EXISTS = 1, ST_NOT_FOUND = 2, ST_FULL = 3, ST_BAD = 4,
      ST_MEM = 5, ST_ECC = 6;

  bit   clk = 0;
  logic rst_n = 0;
  always #1 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // DUT
  logic s_cmd_tvalid = 0;
  wire s_cmd_tready;
  logic [127:0] s_cmd_tdata = 0;
  wire m_sts_tvalid;
  logic m_sts_tready = 0;
  wire [31:0] m_sts_tdata;
  wire m_axi_awvalid;
  logic m_axi_awready = 0;
  wire [3:0] m_axi_awid;
  wire [31:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_wvalid;
  logic w_ready_rand = 0;
  logic w_ok = 0;
  wire m_axi_wready = w_ready_rand && w_ok;
  wire [255:0] m_axi_wdata;
  wire [31:0] m_axi_wstrb;
  wire m_axi_wlast;
  logic m_axi_bvalid = 0;
  wire m_axi_bready;
  logic [1:0] m_axi_bresp = 0;
  wire m_axi_arvalid;
  logic m_axi_arready = 0;
  wire [3:0] m_axi_arid;
  wire [31:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  logic m_axi_rvalid = 0;
  wire m_axi_rready;
  logic [255:0] m_axi_rdata = 0;
  logic [1:0] m_axi_rresp = 0;
  logic csr_upd_enable = 0;
  logic csr_init_start = 0;
  logic csr_init_skip_cnt = 0;
  logic [5:0] csr_kick_limit = 3;
  logic [6263:0] csr_seed;
  wire upd_csr_init_busy, upd_csr_init_done, upd_csr_busy, upd_csr_cnt_stale;
  logic [127:0] rob_upd_pending = 0;
  wire upd_idx_op_req;
  wire [2:0] upd_idx_op_code;
  wire upd_idx_op_family;
  wire [15:0] upd_idx_op_top16;
  wire [16:0] upd_idx_op_count;
  wire [4:0] upd_idx_op_len;
  wire [19:0] upd_idx_op_nh;
  wire upd_idx_op_cover_valid;
  wire [4:0] upd_idx_op_cover_len;
  wire [19:0] upd_idx_op_cover_nh;
  wire [5:0] upd_idx_op_mask_idx;
  wire [47:0] upd_idx_op_mask;
  logic idx_upd_op_done = 0;
  logic idx_upd_op_bad = 0;
  logic idx_upd_bad_valid = 0;
  wire upd_idx_bad_ready;
  logic idx_upd_bad_family = 0;
  logic [15:0] idx_upd_bad_top16 = 0;
  wire upd_bf_init_req;
  logic bf_upd_init_done = 0;
  wire upd_bf_wr_req;
  wire [4:0] upd_bf_wr_bank;
  wire [BF_WORD_AW-1:0] upd_bf_wr_word;
  wire [63:0] upd_bf_wr_data;
  logic bf_upd_wr_done = 0;
  logic bf_upd_perr_valid = 0;
  wire upd_bf_perr_ready;
  logic [4:0] bf_upd_perr_bank = 0;
  logic [BF_WORD_AW-1:0] bf_upd_perr_word = 0;
  wire upd_prb_init_req;
  logic prb_upd_init_done = 0;
  wire upd_prb_req, upd_prb_write;
  wire [2:0] upd_prb_bank;
  wire [HT_BUCKET_AW-1:0] upd_prb_bucket;
  wire [1:0] upd_prb_way;
  wire [87:0] upd_prb_wdata;
  logic prb_upd_done = 0;
  logic [351:0] prb_upd_rdata = 0;
  logic [3:0] prb_upd_rerr = 0;
  wire upd_err_valid;
  wire [63:0] upd_err_rec;
  wire upd_stat_cmd;
  wire [3:0] upd_stat_opcode, upd_stat_code;
  wire [5:0] upd_stat_moves;
  wire [2:0] upd_stat_sat;
  wire upd_stat_rebuild;

  jl_upd #(
      .BF_WORD_AW  (BF_WORD_AW),
      .HT_BUCKET_AW(HT_BUCKET_AW)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_cmd_tvalid(s_cmd_tvalid),
      .s_cmd_tready(s_cmd_tready),
      .s_cmd_tdata(s_cmd_tdata),
      .m_sts_tvalid(m_sts_tvalid),
      .m_sts_tready(m_sts_tready),
      .m_sts_tdata(m_sts_tdata),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(4'd0),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(4'd0),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(1'b1),
      .csr_upd_enable(csr_upd_enable),
      .csr_init_start(csr_init_start),
      .csr_init_skip_cnt(csr_init_skip_cnt),
      .csr_kick_limit(csr_kick_limit),
      .csr_fcnt_base(FCNT_BASE),
      .csr_lcnt_base(LCNT_BASE),
      .csr_seed(csr_seed),
      .upd_csr_init_busy(upd_csr_init_busy),
      .upd_csr_init_done(upd_csr_init_done),
      .upd_csr_busy(upd_csr_busy),
      .upd_csr_cnt_stale(upd_csr_cnt_stale),
      .rob_upd_pending(rob_upd_pending),
      .upd_idx_op_req(upd_idx_op_req),
      .upd_idx_op_code(upd_idx_op_code),
      .upd_idx_op_family(upd_idx_op_family),
      .upd_idx_op_top16(upd_idx_op_top16),
      .upd_idx_op_count(upd_idx_op_count),
      .upd_idx_op_len(upd_idx_op_len),
      .upd_idx_op_nh(upd_idx_op_nh),
      .upd_idx_op_cover_valid(upd_idx_op_cover_valid),
      .upd_idx_op_cover_len(upd_idx_op_cover_len),
      .upd_idx_op_cover_nh(upd_idx_op_cover_nh),
      .upd_idx_op_mask_idx(upd_idx_op_mask_idx),
      .upd_idx_op_mask(upd_idx_op_mask),
      .idx_upd_op_done(idx_upd_op_done),
      .idx_upd_op_bad(idx_upd_op_bad),
      .idx_upd_bad_valid(idx_upd_bad_valid),
      .upd_idx_bad_ready(upd_idx_bad_ready),
      .idx_upd_bad_family(idx_upd_bad_family),
      .idx_upd_bad_top16(idx_upd_bad_top16),
      .upd_bf_init_req(upd_bf_init_req),
      .bf_upd_init_done(bf_upd_init_done),
      .upd_bf_wr_req(upd_bf_wr_req),
      .upd_bf_wr_bank(upd_bf_wr_bank),
      .upd_bf_wr_word(upd_bf_wr_word),
      .upd_bf_wr_data(upd_bf_wr_data),
      .bf_upd_wr_done(bf_upd_wr_done),
      .bf_upd_perr_valid(bf_upd_perr_valid),
      .upd_bf_perr_ready(upd_bf_perr_ready),
      .bf_upd_perr_bank(bf_upd_perr_bank),
      .bf_upd_perr_word(bf_upd_perr_word),
      .upd_prb_init_req(upd_prb_init_req),
      .prb_upd_init_done(prb_upd_init_done),
      .upd_prb_req(upd_prb_req),
      .upd_prb_write(upd_prb_write),
      .upd_prb_bank(upd_prb_bank),
      .upd_prb_bucket(upd_prb_bucket),
      .upd_prb_way(upd_prb_way),
      .upd_prb_wdata(upd_prb_wdata),
      .prb_upd_done(prb_upd_done),
      .prb_upd_rdata(prb_upd_rdata),
      .prb_upd_rerr(prb_upd_rerr),
      .upd_err_valid(upd_err_valid),
      .upd_err_rec(upd_err_rec),
      .upd_stat_cmd(upd_stat_cmd),
      .upd_stat_opcode(upd_stat_opcode),
      .upd_stat_code(upd_stat_code),
      .upd_stat_moves(upd_stat_moves),
      .upd_stat_sat(upd_stat_sat),
      .upd_stat_rebuild(upd_stat_rebuild)
  );

  int errors = 0;
  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // reference hashing and key forms

  function automatic logic [71:0] route_key(bit fam, int len, logic [63:0] prefix);
    logic [63:0] keep = (len == 0) ? 64'd0 : ~(64'hFFFF_FFFF_FFFF_FFFF >> len);
    return {fam, 7'(len), prefix & keep};
  endfunction

  function automatic logic [86:0] h3(logic [71:0] key);
    logic [86:0] h = '0;
    for (int r = 0; r < 72; r++) if (key[r]) h ^= csr_seed[r*87+:87];
    return h;
  endfunction

  function automatic logic [64:0] marker_of(int len, logic [63:0] prefix);
    logic [64:0] m = '0;
    for (int i = 0; i < len; i++) m[64-i] = prefix[63-i];
    m[64-len] = 1'b1;
    return m;
  endfunction

  // key of a stored entry, decoded the long way
  function automatic logic [71:0] entry_key(logic [87:0] e);
    logic [64:0] m = e[66:2];
    int low = 0;
    logic [63:0] p = '0;
    while (low < 65 && !m[low]) low++;
    for (int i = 0; i < 64 - low; i++) p[63-i] = m[64-i];
    return {e[1], 7'(64 - low), p};
  endfunction

  function automatic int bank_a(logic [71:0] key);
    logic [86:0] h = h3(key);
    return h[55:53];
  endfunction
  function automatic int bucket_a(logic [71:0] key);
    logic [86:0] h = h3(key);
    return h[56+:HT_BUCKET_AW];
  endfunction
  function automatic int bank_b(logic [71:0] key);
    logic [86:0] h = h3(key);
    logic [ 2:0] off = h[72:70];
    if (off == 0) off = 1;
    return h[55:53] ^ off;
  endfunction
  function automatic int bucket_b(logic [71:0] key);
    logic [86:0] h = h3(key);
    return h[73+:HT_BUCKET_AW];
  endfunction

  function automatic logic [31:0] fcnt_addr(logic [71:0] key);
    logic [86:0] h = h3(key);
    return FCNT_BASE + 32 * (h[4:0] * NWORD + h[5+:BF_WORD_AW]);
  endfunction
  function automatic logic [31:0] lcnt_addr(logic [71:0] key);
    int len = key[70:64];
    return LCNT_BASE + 4 * ((key[71] * 65536 + key[63:48]) * 64 + (len - 17));
  endfunction

  // hash-table model behind the bucket port

  logic [87:0] ht[8][NBUCKET][4];
  bit ht_err[8][NBUCKET][4];
  logic [71:0] cur_key;
  bit cur_key_valid = 0;
  int routes_nh[logic [71:0]];  // installed routes, key -> next hop
  string events[$];

  function automatic bit present(logic [71:0] key, int nh);
    int ba = bank_a(key), ua = bucket_a(key), bb = bank_b(key), ub = bucket_b(key);
    logic [87:0] want = {1'b0, 20'(nh), marker_of(key[70:64], key[63:0]), key[71], 1'b1};
    for (int w = 0; w < 4; w++) begin
      if (!ht_err[ba][ua][w] && ht[ba][ua][w] == want) return 1;
      if (!ht_err[bb][ub][w] && ht[bb][ub][w] == want) return 1;
    end
    return 0;
  endfunction

  // every installed route but the one being changed must be reachable
  task automatic check_reachable();
    foreach (routes_nh[k]) begin
      if (cur_key_valid && k == cur_key) continue;
      if (!present(k, routes_nh[k]))
        fail($sformatf("route %h unreachable after a bucket write", k));
    end
  endtask

  int prb_wait = 0;
  bit prb_busy = 0;
  logic prb_last_req = 0;
  logic [2:0] prb_bank_q;
  logic [HT_BUCKET_AW-1:0] prb_bucket_q;
  int prb_init_wait = -1;
  int ht_writes = 0;
  always @(posedge clk) begin
    prb_upd_done <= 0;
    prb_upd_init_done <= 0;
    if (!rst_n) prb_busy <= 0;
    else if (!prb_busy && upd_prb_req && !prb_upd_done) begin
      prb_busy <= 1;
      prb_wait <= $urandom_range(0, 6);
      prb_bank_q <= upd_prb_bank;
      prb_bucket_q <= upd_prb_bucket;
    end else if (prb_busy && prb_wait > 0) begin
      prb_wait <= prb_wait - 1;
    end else if (prb_busy) begin
      prb_busy <= 0;
      prb_upd_done <= 1;
      if (upd_prb_write) begin
        ht[upd_prb_bank][upd_prb_bucket][upd_prb_way] = upd_prb_wdata;
        ht_err[upd_prb_bank][upd_prb_bucket][upd_prb_way] = 0;
        ht_writes++;
        events.push_back(upd_prb_wdata[0] ? "H" : "I");
        check_reachable();
        prb_upd_rdata <= 'x;
      end else begin
        for (int w = 0; w < 4; w++) begin
          prb_upd_rdata[w*88+:88] <= ht_err[upd_prb_bank][upd_prb_bucket][w] ?
              ht[upd_prb_bank][upd_prb_bucket][w] ^ 88'h5 : ht[upd_prb_bank][upd_prb_bucket][w];
          prb_upd_rerr[w] <= ht_err[upd_prb_bank][upd_prb_bucket][w];
        end
      end
    end
    if (rst_n && prb_busy && (upd_prb_bank != prb_bank_q || upd_prb_bucket != prb_bucket_q || !upd_prb_req))
      fail("bucket request changed before done");
    if (!rst_n) prb_init_wait <= -1;
    else if (upd_prb_init_req && !prb_upd_init_done && prb_init_wait < 0)
      prb_init_wait <= $urandom_range(5, 40);
    else if (prb_init_wait > 0) prb_init_wait <= prb_init_wait - 1;
    else if (prb_init_wait == 0) begin
      foreach (ht[b, u, w]) begin
        ht[b][u][w] = '0;
        ht_err[b][u][w] = 0;
      end
      prb_upd_init_done <= 1;
      prb_init_wait <= -1;
    end
  end

  // filter model

  logic [63:0] bfw[32][NWORD];
  int bf_wait = -1;
  int parity_rewrites = 0;
  int bf_init_wait = -1;
  always @(posedge clk) begin
    bf_upd_wr_done   <= 0;
    bf_upd_init_done <= 0;
    if (!rst_n) bf_wait <= -1;
    else if (upd_bf_wr_req && !bf_upd_wr_done && bf_wait < 0) bf_wait <= $urandom_range(0, 20);
    else if (bf_wait > 0) bf_wait <= bf_wait - 1;
    else if (bf_wait == 0) begin
      bfw[upd_bf_wr_bank][upd_bf_wr_word] = upd_bf_wr_data;
      // parity rewrites run between commands and are counted apart
      if (dut.upd_repair_q) parity_rewrites++;
      else events.push_back("F");
      bf_upd_wr_done <= 1;
      bf_wait <= -1;
    end
    if (!rst_n) bf_init_wait <= -1;
    else if (upd_bf_init_req && !bf_upd_init_done && bf_init_wait < 0)
      bf_init_wait <= $urandom_range(5, 40);
    else if (bf_init_wait > 0) bf_init_wait <= bf_init_wait - 1;
    else if (bf_init_wait == 0) begin
      foreach (bfw[b, w]) bfw[b][w] = '0;
      bf_upd_init_done <= 1;
      bf_init_wait <= -1;
    end
  end

  // index model

  bit idx_valid[2][65536];
  logic [4:0] idx_len[2][65536];
  logic [19:0] idx_nh[2][65536];
  logic [47:0] idx_mask[2][65536];
  bit idx_bad[2][65536];  // entries that read uncorrectable
  logic [16:0] bad_q[$];  // reports waiting in the index unit
  int fix_checks = 0, fix_writes = 0;
  longint fix_write_cycle = 0;
  int idx_wait = -1;
  int idx_inits = 0;
  logic [2:0] idx_last_code;
  always @(posedge clk) begin
    idx_upd_op_done <= 0;
    if (!rst_n) idx_wait <= -1;
    else if (upd_idx_op_req && !idx_upd_op_done && idx_wait < 0) idx_wait <= $urandom_range(0, 12);
    else if (idx_wait > 0) idx_wait <= idx_wait - 1;
    else if (idx_wait == 0) begin
      automatic int f = upd_idx_op_family;
      idx_last_code = upd_idx_op_code;
      idx_upd_op_bad <= 0;
      case (upd_idx_op_code)
        0: begin
          bad_q.delete();
          for (int ff = 0; ff < 2; ff++)
          for (int t = 0; t < 65536; t++) begin
            idx_bad[ff][t] = 0;
            idx_valid[ff][t] = 0;
            idx_len[ff][t] = 0;
            idx_nh[ff][t] = 0;
            idx_mask[ff][t] = 0;
          end
          idx_inits++;
        end
        1, 2, 3: begin
          for (int t = upd_idx_op_top16; t < upd_idx_op_top16 + upd_idx_op_count; t++) begin
            // a bad entry is left as it is and reported
            if (idx_bad[f][t]) begin
              bad_q.push_back({f[0], t[15:0]});
              continue;
            end
            if (upd_idx_op_code == 1 && (!idx_valid[f][t] || idx_len[f][t] < upd_idx_op_len)) begin
              idx_valid[f][t] = 1;
              idx_len[f][t] = upd_idx_op_len;
              idx_nh[f][t] = upd_idx_op_nh;
            end else if (upd_idx_op_code == 2 && idx_valid[f][t] && idx_len[f][t] == upd_idx_op_len) begin
              idx_valid[f][t] = upd_idx_op_cover_valid;
              idx_len[f][t] = upd_idx_op_cover_valid ? upd_idx_op_cover_len : 0;
              idx_nh[f][t] = upd_idx_op_cover_valid ? upd_idx_op_cover_nh : 0;
            end else if (upd_idx_op_code == 3 && idx_valid[f][t] && idx_len[f][t] == upd_idx_op_len) begin
              idx_nh[f][t] = upd_idx_op_nh;
            end
          end
          events.push_back("W");
        end
        4: begin
          if (idx_bad[f][upd_idx_op_top16]) bad_q.push_back({f[0], upd_idx_op_top16});
          else idx_mask[f][upd_idx_op_top16][upd_idx_op_mask_idx] = 1;
          events.push_back("S");
        end
        5: begin
          if (idx_bad[f][upd_idx_op_top16]) bad_q.push_back({f[0], upd_idx_op_top16});
          else idx_mask[f][upd_idx_op_top16][upd_idx_op_mask_idx] = 0;
          events.push_back("X");
        end
        6: begin
          idx_upd_op_bad <= idx_bad[f][upd_idx_op_top16];
          fix_checks++;
        end
        7: begin
          automatic int t = upd_idx_op_top16;
          idx_valid[f][t] = upd_idx_op_cover_valid;
          idx_len[f][t] = upd_idx_op_cover_valid ? upd_idx_op_cover_len : 0;
          idx_nh[f][t] = upd_idx_op_cover_valid ? upd_idx_op_cover_nh : 0;
          idx_mask[f][t] = f ? upd_idx_op_mask : {32'd0, upd_idx_op_mask[15:0]};
          idx_bad[f][t] = 0;
          fix_writes++;
          fix_write_cycle = cycle;
        end
        default: fail("unknown index operation");
      endcase
      idx_upd_op_done <= 1;
      idx_wait <= -1;
    end
  end

  // report queue of the index unit
  always @(posedge clk) begin
    if (rst_n && idx_upd_bad_valid && upd_idx_bad_ready) void'(bad_q.pop_front());
  end
  always @(negedge clk) begin
    idx_upd_bad_valid  <= rst_n && bad_q.size() > 0;
    idx_upd_bad_family <= bad_q.size() > 0 ? bad_q[0][16] : 1'b0;
    idx_upd_bad_top16  <= bad_q.size() > 0 ? bad_q[0][15:0] : 16'd0;
  end

  // counter memory model with in-order responses and error injection

  logic [255:0] mem[int];
  int mem_lat_min = 1, mem_lat_max = 30;
  bit fail_next_read = 0, fail_next_write = 0;
  int fail_read_at = -1;  // the read with this number fails
  int rd_beats[$];  // beats read, in order
  int failed_writes[$];  // beat numbers whose write failed
  longint err_addr_q[$];
  typedef struct {
    longint due;
    int beat;
    bit err;
  } rd_t;
  rd_t rq[$];
  typedef struct {
    int beat;
    int len;
    bit err;
    bit single;
  } aw_t;
  aw_t awq[$];
  typedef struct {
    longint due;
    int beat;
    int len;
    bit err;
    bit single;
  } b_t;
  b_t bq[$];
  aw_t wcur;
  bit wcur_valid = 0;
  int wbeat = 0;
  longint zero_f = 0, zero_l = 0, zero_other = 0;
  int reads_issued = 0;
  bit zero_window = 0;

  // commands never write while initialisation runs its parts
  always @(posedge clk) begin
    if (upd_prb_init_req) zero_window <= 1;
    else if (!upd_csr_init_busy) zero_window <= 0;
  end

  function automatic bit beat_in_flight(int beat);
    foreach (awq[i]) if (beat >= awq[i].beat && beat < awq[i].beat + awq[i].len) return 1;
    foreach (bq[i]) if (beat >= bq[i].beat && beat < bq[i].beat + bq[i].len) return 1;
    if (wcur_valid && beat >= wcur.beat && beat < wcur.beat + wcur.len) return 1;
    return 0;
  endfunction

  function automatic logic [255:0] mem_read(int beat);
    return mem.exists(beat) ? mem[beat] : '0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rq.delete();
      awq.delete();
      bq.delete();
      wcur_valid = 0;
      m_axi_rvalid <= 0;
      m_axi_bvalid <= 0;
    end else begin
      // address acceptance
      if (m_axi_arvalid && m_axi_arready) begin
        rd_t r;
        automatic int beat = m_axi_araddr >> 5;
        if (m_axi_arsize != 5 || m_axi_arburst != 1 || m_axi_arlen != 0 || m_axi_arid != 0)
          fail("bad read attributes");
        if (m_axi_araddr[4:0] != 0) fail("unaligned read");
        if (beat_in_flight(beat))
          fail($sformatf("read of beat %h while a write to it is outstanding", beat));
        r.due = cycle + $urandom_range(mem_lat_min, mem_lat_max);
        r.beat = beat;
        r.err = fail_next_read || (reads_issued == fail_read_at);
        fail_next_read = 0;
        rq.push_back(r);
        rd_beats.push_back(beat);
        reads_issued++;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        aw_t a;
        if (m_axi_awsize != 5 || m_axi_awburst != 1 || m_axi_awid != 0)
          fail("bad write attributes");
        if (m_axi_awaddr[4:0] != 0) fail("unaligned write");
        if ((m_axi_awaddr & 32'hFFF) + (m_axi_awlen + 1) * 32 > 4096) fail("burst crosses 4 KiB");
        a.beat = m_axi_awaddr >> 5;
        a.len = m_axi_awlen + 1;
        a.single = !zero_window;
        a.err = fail_next_write && a.single;
        if (a.err) fail_next_write = 0;
        awq.push_back(a);
      end
      // write data
      if (m_axi_wvalid && m_axi_wready) begin
        if (!wcur_valid) begin
          if (awq.size() == 0) fail("write data ahead of its address");
          else begin
            wcur = awq.pop_front();
            wcur_valid = 1;
            wbeat = 0;
          end
        end
        if (wcur_valid) begin
          automatic int beat = wcur.beat + wbeat;
          if (m_axi_wlast != (wbeat == wcur.len - 1)) fail("wlast misplaced");
          if (!wcur.err) begin
            automatic logic [255:0] d = mem_read(beat);
            for (int b = 0; b < 32; b++) if (m_axi_wstrb[b]) d[b*8+:8] = m_axi_wdata[b*8+:8];
            if (d == '0) mem.delete(beat);
            else mem[beat] = d;
          end
          if (!wcur.single) begin
            if (beat >= (FCNT_BASE >> 5) && beat < (FCNT_BASE >> 5) + FCNT_BEATS) zero_f++;
            else if (beat >= (LCNT_BASE >> 5) && beat < (LCNT_BASE >> 5) + LCNT_BEATS) zero_l++;
            else zero_other++;
            if (m_axi_wdata != '0 || m_axi_wstrb != '1) fail("zeroing beat not zero");
          end
          wbeat++;
          if (wbeat == wcur.len) begin
            b_t bb;
            bb.due = cycle + $urandom_range(mem_lat_min, mem_lat_max);
            bb.beat = wcur.beat;
            bb.len = wcur.len;
            bb.err = wcur.err;
            bb.single = wcur.single;
            bq.push_back(bb);
            wcur_valid = 0;
          end
        end
      end
      // responses
      if (m_axi_rvalid && m_axi_rready) m_axi_rvalid <= 0;
      if ((!m_axi_rvalid || m_axi_rready) && rq.size() > 0 && rq[0].due <= cycle) begin
        automatic rd_t r = rq.pop_front();
        m_axi_rvalid <= 1;
        m_axi_rdata  <= r.err ? {8{32'hDEAD_BEEF}} : mem_read(r.beat);
        m_axi_rresp  <= r.err ? 2'b10 : 2'b00;
        if (r.err) err_addr_q.push_back({32'd4, r.beat * 32});
      end
      if (m_axi_bvalid && m_axi_bready) m_axi_bvalid <= 0;
      if ((!m_axi_bvalid || m_axi_bready) && bq.size() > 0 && bq[0].due <= cycle) begin
        automatic b_t bb = bq.pop_front();
        m_axi_bvalid <= 1;
        m_axi_bresp  <= bb.err ? 2'b10 : 2'b00;
        if (bb.err) begin
          failed_writes.push_back(bb.beat);
          err_addr_q.push_back({32'd5, bb.beat * 32});
        end
        if (bb.single) events.push_back("C");
      end
    end
    // data is taken only behind its address
    w_ok <= (awq.size() > 0) || wcur_valid;
  end

  // random ready on the address and data channels
  always @(posedge clk) begin
    m_axi_arready <= ($urandom_range(0, 3) != 0);
    m_axi_awready <= ($urandom_range(0, 3) != 0);
    w_ready_rand  <= ($urandom_range(0, 4) != 0);
  end

  // error records
  always @(posedge clk) begin
    if (rst_n && upd_err_valid) begin
      longint e;
      if (err_addr_q.size() == 0) fail("error record without an error response");
      else begin
        e = err_addr_q.pop_front();
        if (upd_err_rec[63:32] != e[31:0])
          fail($sformatf("error record address %h, expected %h", upd_err_rec[63:32], e[31:0]));
        if (upd_err_rec[1:0] != 2'b10 || upd_err_rec[19:16] != 4 || upd_err_rec[23:20] != e[35:32] ||
            upd_err_rec[27:24] != 1 || upd_err_rec[15:2] != 0 || upd_err_rec[31:28] != 0)
          fail($sformatf("error record word 0 %h", upd_err_rec[31:0]));
      end
    end
  end

  // lookups in flight and the fence

  logic [127:0] fence_mask = 0;
  bit first_write_due = 0;
  int fence_checks = 0;
  int fix_fence_checks = 0;
  int slot_life[128];
  bit long_lookups = 0;
  bit lookups_on = 1;
  wire onchip_write_start = (upd_prb_req && upd_prb_write) || upd_bf_wr_req ||
      (upd_idx_op_req && upd_idx_op_code != 6);
  logic onchip_write_start_q = 0;
  always @(posedge clk) begin
    automatic logic [127:0] next = rob_upd_pending;
    automatic int slot = $urandom_range(0, 127);
    for (int s = 0; s < 128; s++) begin
      if (next[s] && slot_life[s] <= 1) next[s] = 0;
      if (slot_life[s] > 0) slot_life[s]--;
    end
    // most lookups finish quickly, a few stay in flight for hundreds of cycles
    if (lookups_on && !upd_csr_init_busy && $urandom_range(0, 2) == 0 && !next[slot]) begin
      next[slot] = 1;
      slot_life[slot] = (long_lookups && $urandom_range(0, 19) == 0) ? $urandom_range(100, 1000) :
          $urandom_range(2, 40);
    end
    rob_upd_pending <= next;
    fence_mask <= fence_mask & next;
    onchip_write_start_q <= onchip_write_start;
    if (onchip_write_start && !onchip_write_start_q && first_write_due) begin
      if ((fence_mask & rob_upd_pending) != 0) fail("on-chip write before the fence cleared");
      first_write_due = 0;
      fence_checks++;
    end
    // every write done leaves the lookups then in flight behind the fence
    if (onchip_write_start && !onchip_write_start_q && upd_idx_op_req && upd_idx_op_code == 7) begin
      if ((fence_mask & rob_upd_pending) != 0) fail("index repair write before the fence cleared");
      fix_fence_checks++;
    end
    if ((prb_upd_done && upd_prb_write) || bf_upd_wr_done ||
        (idx_upd_op_done && idx_last_code != 0 && idx_last_code != 6))
      fence_mask <= next | rob_upd_pending;
  end

  // reference model of the route table, counters, counts and mask bits

  logic [3:0] cnt_model[int][64];  // beat -> counters
  longint lcnt_model[int];  // byte address -> count
  bit mask_model[bit [22:0]];  // {family, top16, index}
  int sat_expected = 0, sat_seen = 0;
  int status_count[7];
  int moves_total = 0;
  int moves_hist[4];
  int stat_cmds = 0;
  int statuses = 0;

  always @(posedge clk) begin
    if (upd_stat_cmd) stat_cmds++;
    sat_seen += upd_stat_sat;
  end

  function automatic logic [3:0] model_cnt(int beat, int j);
    if (!cnt_model.exists(beat)) return 0;
    return cnt_model[beat][j];
  endfunction

  // breadth-first search over the table as it stands: fewest moves to a free way
  function automatic int min_moves(logic [71:0] key, int limit);
    int qb[$], qu[$], qd[$];
    bit seen[int];
    int ba = bank_a(key), ua = bucket_a(key), bb = bank_b(key), ub = bucket_b(key);
    qb.push_back(ba);
    qu.push_back(ua);
    qd.push_back(0);
    qb.push_back(bb);
    qu.push_back(ub);
    qd.push_back(0);
    seen[ba*NBUCKET+ua] = 1;
    seen[bb*NBUCKET+ub] = 1;
    for (int i = 0; i < qb.size(); i++) begin
      int b = qb[i], u = qu[i], d = qd[i];
      for (int w = 0; w < 4; w++) if (!ht[b][u][w][0] && !ht_err[b][u][w]) return d;
      if (d == limit) continue;
      for (int w = 0; w < 4; w++) begin
        logic [71:0] k;
        int ob, ou;
        if (ht_err[b][u][w]) continue;
        k = entry_key(ht[b][u][w]);
        if (bank_a(k) == b && bucket_a(k) == u) begin
          ob = bank_b(k);
          ou = bucket_b(k);
        end else begin
          ob = bank_a(k);
          ou = bucket_a(k);
        end
        if (seen.exists(ob * NBUCKET + ou)) continue;
        seen[ob*NBUCKET+ou] = 1;
        qb.push_back(ob);
        qu.push_back(ou);
        qd.push_back(d + 1);
      end
    end
    return -1;
  endfunction

  function automatic bit bucket_has_err(logic [71:0] key);
    for (int w = 0; w < 4; w++)
    if (ht_err[bank_a(key)][bucket_a(key)][w] || ht_err[bank_b(key)][bucket_b(key)][w]) return 1;
    return 0;
  endfunction

  // apply a long route's counter changes, skipping beats whose write failed
  task automatic apply_counters(logic [71:0] key, bit inc, output bit count_zero);
    logic [86:0] h = h3(key);
    int fbeat = fcnt_addr(key) >> 5;
    int laddr = lcnt_addr(key);
    bit fdone = 1, ldone = 1;
    bit seen_pos[64];
    foreach (failed_writes[i]) begin
      if (failed_writes[i] == fbeat) fdone = 0;
      if (failed_writes[i] == laddr >> 5) ldone = 0;
    end
    if (fdone) begin
      if (!cnt_model.exists(fbeat)) for (int j = 0; j < 64; j++) cnt_model[fbeat][j] = 0;
      for (int k = 0; k < 6; k++) begin
        int p = h[17+6*k+:6];
        if (seen_pos[p]) continue;
        seen_pos[p] = 1;
        if (cnt_model[fbeat][p] == 15) begin
          if (inc) sat_expected++;
        end else if (inc) cnt_model[fbeat][p] = cnt_model[fbeat][p] + 1;
        else if (cnt_model[fbeat][p] != 0) cnt_model[fbeat][p] = cnt_model[fbeat][p] - 1;
      end
    end
    if (!lcnt_model.exists(laddr)) lcnt_model[laddr] = 0;
    if (ldone) begin
      if (inc) lcnt_model[laddr]++;
      else if (lcnt_model[laddr] != 0) lcnt_model[laddr]--;
    end
    count_zero = (lcnt_model[laddr] == 0);
  endtask

  function automatic logic [63:0] model_word(int beat);
    logic [63:0] w = 0;
    for (int j = 0; j < 64; j++) w[j] = (model_cnt(beat, j) != 0);
    return w;
  endfunction

  // command driver

  function automatic logic [127:0] make_cmd(int op, bit fam, int len, logic [63:0] prefix, int nh,
                                            int tag);
    logic [127:0] c = '0;
    c[3:0] = op;
    c[4] = fam;
    c[11:5] = len;
    c[31:16] = tag;
    c[51:32] = nh;
    c[127:64] = prefix;
    return c;
  endfunction

  int tag_next = 1;
  int last_moves = 0;

  task automatic send(logic [127:0] cmd, output logic [31:0] sts);
    longint start;
    cmd[31:16] = tag_next[15:0];
    tag_next++;
    events.delete();
    failed_writes.delete();
    s_cmd_tdata  <= cmd;
    s_cmd_tvalid <= 1;
    @(posedge clk);
    while (!s_cmd_tready) @(posedge clk);
    s_cmd_tvalid <= 0;
    first_write_due = (statuses > 0);
    start = cycle;
    forever begin
      m_sts_tready <= ($urandom_range(0, 3) != 0);
      @(posedge clk);
      if (m_sts_tvalid && m_sts_tready) break;
      if (cycle - start > 200000) $fatal(1, "no status for command %h", cmd);
    end
    sts = m_sts_tdata;
    m_sts_tready <= 0;
    statuses++;
    if (sts[15:0] != cmd[31:16])
      fail($sformatf("status tag %h, expected %h", sts[15:0], cmd[31:16]));
    if (sts[23:20] != cmd[3:0]) fail("status opcode");
    if (sts[31:30] != 0) fail("status reserved bits");
  endtask

  function automatic string repeat_h(int n);
    string s = "";
    for (int i = 0; i < n; i++) s = {s, "H"};
    return s;
  endfunction

  function automatic string joined();
    string s = "";
    foreach (events[i]) s = {s, events[i]};
    return s;
  endfunction

  // one route command against the model; returns the status code
  task automatic route_cmd(int op, bit fam, int len, logic [63:0] prefix, int nh, bit rd_err = 0,
                           bit wr_err = 0, output int code);
    logic [127:0] cmd = make_cmd(op, fam, len, prefix, nh, 0);
    logic [71:0] key = route_key(fam, len, prefix);
    bit bad = (len > (fam ? 64 : 32)) || ((prefix & (64'hFFFF_FFFF_FFFF_FFFF >> len)) != 0 && len < 64) ||
        (len == 0 && prefix != 0) || !(op inside {OP_INS, OP_DEL, OP_MOD});
    bit is_long = len > 16;
    int exp_code, exp_moves = 0, limit;
    bit exp_cover_valid = 0;
    int cover_len = 0, cover_nh = 0;
    logic [31:0] sts;
    bit count_zero;
    string exp_ev = "";
    limit = (csr_kick_limit > 3) ? 3 : csr_kick_limit;

    // expected outcome
    if (bad) exp_code = ST_BAD;
    else if (op == OP_INS) begin
      if (routes_nh.exists(key)) exp_code = ST_EXISTS;
      else if (bucket_has_err(key)) exp_code = ST_ECC;
      else begin
        int m = min_moves(key, limit);
        if (m < 0) exp_code = ST_FULL;
        else begin
          exp_code  = (is_long && (rd_err || wr_err)) ? ST_MEM : ST_OK;
          exp_moves = m;
        end
      end
    end else begin
      if (!routes_nh.exists(key)) exp_code = bucket_has_err(key) ? ST_ECC : ST_NOT_FOUND;
      else if (op == OP_DEL && !is_long) begin
        exp_code = ST_OK;
        for (int l = len - 1; l >= 0; l--) begin
          logic [71:0] ck = route_key(fam, l, prefix);
          if (routes_nh.exists(ck)) begin
            exp_cover_valid = 1;
            cover_len = l;
            cover_nh = routes_nh[ck];
            break;
          end
          if (bucket_has_err(ck)) begin
            exp_code = ST_ECC;
            break;
          end
        end
      end else exp_code = (op == OP_DEL && is_long && (rd_err || wr_err)) ? ST_MEM : ST_OK;
    end

    fail_next_read = rd_err;
    fail_next_write = wr_err && !rd_err;
    cur_key = key;
    cur_key_valid = 1;
    send(cmd, sts);
    code = sts[19:16];
    if (code != exp_code)
      fail($sformatf(
           "op %0d fam %0d /%0d %h: status %0d, expected %0d", op, fam, len, prefix, code, exp_code
           ));
    fail_next_read  = 0;
    fail_next_write = 0;

    // model update and expected on-chip order
    if (code == exp_code && code == ST_OK) begin
      if (op == OP_INS) begin
        if (sts[29:24] != exp_moves)
          fail($sformatf("moves %0d, expected %0d", sts[29:24], exp_moves));
        moves_total += exp_moves;
        moves_hist[exp_moves]++;
        last_moves = exp_moves;
        routes_nh[key] = nh;
        if (is_long) begin
          apply_counters(key, 1, count_zero);
          mask_model[{fam, prefix[63:48], 6'(len-17)}] = 1;
          exp_ev = {"CCFS", repeat_h(exp_moves + 1)};
        end else exp_ev = {repeat_h(exp_moves + 1), "W"};
      end else if (op == OP_DEL) begin
        routes_nh.delete(key);
        if (is_long) begin
          apply_counters(key, 0, count_zero);
          if (count_zero) mask_model[{fam, prefix[63:48], 6'(len-17)}] = 0;
          exp_ev = count_zero ? "ICCXF" : "ICCF";
        end else exp_ev = "WI";
      end else begin
        routes_nh[key] = nh;
        exp_ev = is_long ? "H" : "HW";
      end
    end else if (code == exp_code && code == ST_MEM) begin
      if (rd_err) exp_ev = "";
      else if (op == OP_INS) begin
        exp_ev = "CC";
        apply_counters(key, 1, count_zero);
      end else begin
        exp_ev = "ICC";
        routes_nh.delete(key);
        apply_counters(key, 0, count_zero);
      end
      if (!upd_csr_cnt_stale) fail("counter-stale flag not set after a memory error");
    end
    if (code == exp_code && joined() != exp_ev)
      fail($sformatf(
           "op %0d /%0d status %0d: on-chip order %s, expected %s", op, len, code, joined(), exp_ev
           ));
    cur_key_valid = 0;
    status_count[code]++;
  endtask

  // checks of the final state

  task automatic check_table();
    int seen_routes = 0;
    foreach (ht[b, u, w]) begin
      if (ht_err[b][u][w] || !ht[b][u][w][0]) continue;
      begin
        logic [71:0] k = entry_key(ht[b][u][w]);
        if (!routes_nh.exists(k))
          fail($sformatf("stray entry %h in bank %0d bucket %0d way %0d", ht[b][u][w], b, u, w));
        else if (ht[b][u][w][86:67] != routes_nh[k]) fail("entry next hop differs from the model");
        else if (!((bank_a(k) == b && bucket_a(k) == u) || (bank_b(k) == b && bucket_b(k) == u)))
          fail("entry outside its two buckets");
        seen_routes++;
      end
    end
    if (seen_routes != routes_nh.size())
      fail($sformatf("table holds %0d entries, model %0d routes", seen_routes, routes_nh.size()));
  endtask

  task automatic check_counters();
    foreach (cnt_model[beat]) begin
      logic [255:0] d = mem_read(beat);
      for (int j = 0; j < 64; j++)
      if (d[4*j+:4] != cnt_model[beat][j])
        fail($sformatf(
             "counter %0d of beat %h is %0d, model %0d", j, beat, d[4*j+:4], cnt_model[beat][j]));
      begin
        int idx = beat - (FCNT_BASE >> 5);
        if (bfw[idx/NWORD][idx%NWORD] != model_word(beat))
          fail($sformatf(
               "filter word %0d/%0d %h, model %h",
               idx / NWORD,
               idx % NWORD,
               bfw[idx/NWORD][idx%NWORD],
               model_word(
                   beat
               )
               ));
      end
    end
    foreach (lcnt_model[a]) begin
      logic [255:0] d = mem_read(a >> 5);
      if (d[(a%32)*8+:32] != lcnt_model[a])
        fail($sformatf("length count at %h is %0d, model %0d", a, d[(a%32)*8+:32], lcnt_model[a]));
    end
    foreach (mask_model[m])
      if (idx_mask[m[22]][m[21:6]][m[5:0]] != mask_model[m])
        fail($sformatf(
             "mask bit %h is %0d, model %0d", m, idx_mask[m[22]][m[21:6]][m[5:0]], mask_model[m]));
  endtask

  task automatic check_index();
    bit ev[2][65536];
    logic [4:0] el[2][65536];
    logic [19:0] en[2][65536];
    for (int l = 0; l <= 16; l++)
      foreach (routes_nh[k]) begin
        if (k[70:64] != l) continue;
        for (int t = k[63:48]; t < k[63:48] + (1 << (16 - l)); t++) begin
          ev[k[71]][t] = 1;
          el[k[71]][t] = l;
          en[k[71]][t] = routes_nh[k];
        end
      end
    for (int f = 0; f < 2; f++)
      for (int t = 0; t < 65536; t++)
        if (idx_valid[f][t] != ev[f][t] || (ev[f][t] && (idx_len[f][t] != el[f][t] || idx_nh[f][t] != en[f][t])))
          fail($sformatf(
               "index %0d/%h: %0d /%0d nh %h, model %0d /%0d nh %h",
               f,
               t,
               idx_valid[f][t],
               idx_len[f][t],
               idx_nh[f][t],
               ev[f][t],
               el[f][t],
               en[f][t]
               ));
  endtask

  // initialisation

  task automatic init_table(bit skip);
    longint start = cycle;
    int inits_before = idx_inits;
    csr_init_skip_cnt <= skip;
    csr_init_start <= 1;
    @(posedge clk);
    csr_init_start <= 0;
    @(posedge clk);
    if (!upd_csr_init_busy) fail("init busy not raised");
    while (!upd_csr_init_done || upd_csr_init_busy) begin
      @(posedge clk);
      if ((upd_bf_init_req || upd_prb_init_req || (upd_idx_op_req && upd_idx_op_code == 0)) && rob_upd_pending != 0)
        fail("initialisation started with lookups in flight");
      if (s_cmd_tready && upd_csr_init_busy) fail("command accepted during initialisation");
    end
    if (idx_inits != inits_before + 1) fail("index not initialised");
    if (upd_csr_cnt_stale) fail("counter-stale flag survived initialisation");
    routes_nh.delete();
    mask_model.delete();
    if (!skip) begin
      cnt_model.delete();
      lcnt_model.delete();
    end
    $display("init (skip %0d) took %0d cycles", skip, cycle - start);
  endtask

  // route generators

  logic [15:0] tops[4] = '{16'h0A01, 16'h0A02, 16'hC0A8, 16'h2001};
  typedef struct {
    bit fam;
    int len;
    logic [63:0] prefix;
  } route_t;

  function automatic route_t random_route();
    route_t r;
    logic [63:0] p = {$urandom, $urandom};
    r.fam = $urandom_range(0, 1);
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: r.len = $urandom_range(0, 16);
      default: r.len = $urandom_range(17, r.fam ? 64 : 32);
    endcase
    // few distinct /16s and short suffixes, so routes nest and share counts
    p[63:48] = tops[$urandom_range(0, 3)];
    p[47:0]  = p[47:0] & {6'h3, 42'h0};
    if (r.len > 16 && $urandom_range(0, 1)) p[47-:8] = $urandom;
    r.prefix = (r.len == 0) ? 64'd0 : p & ~(64'hFFFF_FFFF_FFFF_FFFF >> r.len);
    if (!r.fam) r.prefix[31:0] = 0;
    return r;
  endfunction

  // index repair

  int rebuild_pulses = 0;
  longint cmd_accept_cycle = 0;
  int jobs_while_waiting = 0, jobs_while_waiting_max = 0;
  always @(posedge clk) begin
    if (rst_n && upd_stat_rebuild) rebuild_pulses++;
    if (rst_n && s_cmd_tvalid && s_cmd_tready) begin
      cmd_accept_cycle = cycle;
      jobs_while_waiting = 0;
    end else if (rst_n && s_cmd_tvalid && (dut.upd_parity_start || dut.upd_fix_start)) begin
      jobs_while_waiting++;
      if (jobs_while_waiting > jobs_while_waiting_max) jobs_while_waiting_max = jobs_while_waiting;
      if (jobs_while_waiting > 1) fail("a second background job ran ahead of a waiting command");
    end
  end

  // the entry a rebuild must write, from the table and the counts in memory
  task automatic fix_expect(bit fam, logic [15:0] top, output bit v, output logic [4:0] l,
                            output logic [19:0] nh, output logic [47:0] mask);
    v = 0;
    l = 0;
    nh = 0;
    mask = 0;
    for (int len = 16; len >= 0; len--) begin
      logic [71:0] k = route_key(fam, len, {top, 48'd0});
      if (routes_nh.exists(k)) begin
        v  = 1;
        l  = len;
        nh = routes_nh[k];
        break;
      end
    end
    for (int i = 0; i < (fam ? 48 : 16); i++) begin
      int a = LCNT_BASE + 4 * ((fam * 65536 + top) * 64 + i);
      logic [255:0] d = mem_read(a >> 5);
      mask[i] = (d[(a%32)*8+:32] != 0);
    end
  endtask

  task automatic check_fixed(bit fam, logic [15:0] top, string what);
    bit v;
    logic [4:0] l;
    logic [19:0] nh;
    logic [47:0] mask;
    fix_expect(fam, top, v, l, nh, mask);
    if (idx_bad[fam][top]) fail($sformatf("%s: entry %0d/%h still bad", what, fam, top));
    else if (idx_valid[fam][top] != v || idx_len[fam][top] != l || idx_nh[fam][top] != nh ||
             idx_mask[fam][top] != mask)
      fail($sformatf(
           "%s: entry %0d/%h rebuilt as %0d /%0d nh %h mask %h, want %0d /%0d nh %h mask %h",
           what, fam, top, idx_valid[fam][top], idx_len[fam][top], idx_nh[fam][top],
           idx_mask[fam][top], v, l, nh, mask));
  endtask

  // an entry goes bad in the index and a lookup reports it
  task automatic break_entry(bit fam, logic [15:0] top, bit report = 1);
    idx_bad[fam][top] = 1;
    idx_valid[fam][top] = $urandom_range(0, 1);
    idx_len[fam][top] = $urandom;
    idx_nh[fam][top] = $urandom;
    idx_mask[fam][top] = {$urandom, $urandom};
    if (report) bad_q.push_back({fam, top});
  endtask

  // wait until no report is left and the engine is idle
  task automatic fix_settle(int limit, output longint took);
    longint start = cycle;
    @(posedge clk);
    while (bad_q.size() != 0 || upd_csr_busy) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail("repair did not finish");
        break;
      end
    end
    took = cycle - start;
  endtask

  task automatic fix_one(bit fam, logic [15:0] top, string what, bit want_long, bit want_short);
    longint took;
    int writes = fix_writes, pulses = rebuild_pulses, reads = reads_issued;
    bit v;
    logic [4:0] l;
    logic [19:0] nh;
    logic [47:0] mask;
    fix_expect(fam, top, v, l, nh, mask);
    if (want_short && !v) fail($sformatf("%s: no short route to rebuild from", what));
    if (want_long && mask == 0) fail($sformatf("%s: no long route to rebuild from", what));
    rd_beats.delete();
    break_entry(fam, top);
    fix_settle(20000, took);
    repeat (4) @(posedge clk);
    check_fixed(fam, top, what);
    if (fix_writes != writes + 1) fail($sformatf("%s: %0d index writes", what, fix_writes - writes));
    if (rebuild_pulses != pulses + 1) fail($sformatf("%s: rebuild statistic %0d", what, rebuild_pulses - pulses));
    if (reads_issued - reads != (fam ? 6 : 2)) fail($sformatf("%s: %0d count reads", what, reads_issued - reads));
    foreach (rd_beats[i])
    if (rd_beats[i] != ((LCNT_BASE + 256 * (fam * 65536 + top)) >> 5) + i)
      fail($sformatf("%s: read %0d of beat %h", what, i, rd_beats[i]));
    $display("%s: rebuilt in %0d cycles", what, took);
  endtask

  // read behind a write to the same beat, on a master of its own whose
  // memory holds the write response until released
  logic mx_rd_valid = 0, mx_wr_valid = 0, mx_hold_b = 1;
  logic [31:0] mx_rd_addr = 0, mx_wr_addr = 0;
  logic [255:0] mx_wr_data = 0;
  wire mx_rd_ready, mx_rd_rsp_valid, mx_rd_rsp_error, mx_wr_ready, mx_wr_rsp_valid, mx_wr_rsp_error;
  wire [255:0] mx_rd_rsp_data;
  wire mx_zero_done;
  wire mx_awvalid, mx_wvalid, mx_bready, mx_arvalid, mx_rready, mx_wlast;
  wire [3:0] mx_awid, mx_arid;
  wire [31:0] mx_awaddr, mx_araddr, mx_wstrb;
  wire [7:0] mx_awlen, mx_arlen;
  wire [2:0] mx_awsize, mx_arsize;
  wire [1:0] mx_awburst, mx_arburst;
  wire [255:0] mx_wdata;
  logic mx_bvalid = 0, mx_rvalid = 0;
  logic [255:0] mx_rdata = 0;
  wire mx_err_valid;
  wire [63:0] mx_err_rec;
  logic [255:0] mx_mem[int];
  longint mx_b_cycle = -1, mx_ar_cycles[$];
  logic [31:0] mx_ar_addrs[$];
  int mx_r_due = -1;
  logic [31:0] mx_r_addr;
  int mx_aw_beat = -1;

  jl_upd_mem #(
      .BF_WORD_AW(BF_WORD_AW)
  ) u_mem_only (
      .clk             (clk),
      .rst_n           (rst_n),
      .mem_rd_valid    (mx_rd_valid),
      .mem_rd_ready    (mx_rd_ready),
      .mem_rd_addr     (mx_rd_addr),
      .mem_rd_rsp_valid(mx_rd_rsp_valid),
      .mem_rd_rsp_data (mx_rd_rsp_data),
      .mem_rd_rsp_error(mx_rd_rsp_error),
      .mem_wr_valid    (mx_wr_valid),
      .mem_wr_ready    (mx_wr_ready),
      .mem_wr_addr     (mx_wr_addr),
      .mem_wr_data     (mx_wr_data),
      .mem_wr_strb     ({32{1'b1}}),
      .mem_wr_rsp_valid(mx_wr_rsp_valid),
      .mem_wr_rsp_error(mx_wr_rsp_error),
      .mem_zero_req    (1'b0),
      .mem_zero_done   (mx_zero_done),
      .mem_fcnt_base   (FCNT_BASE),
      .mem_lcnt_base   (LCNT_BASE),
      .m_axi_awvalid   (mx_awvalid),
      .m_axi_awready   (1'b1),
      .m_axi_awid      (mx_awid),
      .m_axi_awaddr    (mx_awaddr),
      .m_axi_awlen     (mx_awlen),
      .m_axi_awsize    (mx_awsize),
      .m_axi_awburst   (mx_awburst),
      .m_axi_wvalid    (mx_wvalid),
      .m_axi_wready    (1'b1),
      .m_axi_wdata     (mx_wdata),
      .m_axi_wstrb     (mx_wstrb),
      .m_axi_wlast     (mx_wlast),
      .m_axi_bvalid    (mx_bvalid),
      .m_axi_bready    (mx_bready),
      .m_axi_bresp     (2'b00),
      .m_axi_arvalid   (mx_arvalid),
      .m_axi_arready   (1'b1),
      .m_axi_arid      (mx_arid),
      .m_axi_araddr    (mx_araddr),
      .m_axi_arlen     (mx_arlen),
      .m_axi_arsize    (mx_arsize),
      .m_axi_arburst   (mx_arburst),
      .m_axi_rvalid    (mx_rvalid),
      .m_axi_rready    (mx_rready),
      .m_axi_rdata     (mx_rdata),
      .m_axi_rresp     (2'b00),
      .mem_err_valid   (mx_err_valid),
      .mem_err_rec     (mx_err_rec)
  );

  // its memory: data lands with the write beat, the response waits for release
  always @(posedge clk) begin
    if (!rst_n) begin
      mx_bvalid <= 0;
      mx_rvalid <= 0;
      mx_aw_beat = -1;
      mx_r_due = -1;
    end else begin
      if (mx_awvalid) mx_aw_beat = mx_awaddr >> 5;
      if (mx_wvalid) mx_mem[mx_aw_beat] = mx_wdata;
      if (mx_bvalid && mx_bready) begin
        mx_bvalid <= 0;
        mx_b_cycle = cycle;
      end else if (!mx_bvalid && mx_aw_beat >= 0 && !mx_hold_b) begin
        mx_bvalid  <= 1;
        mx_aw_beat = -1;
      end
      if (mx_arvalid) begin
        mx_ar_cycles.push_back(cycle);
        mx_ar_addrs.push_back(mx_araddr);
        mx_r_due  = 3;
        mx_r_addr = mx_araddr;
      end
      if (mx_rvalid && mx_rready) mx_rvalid <= 0;
      if (mx_r_due > 0) mx_r_due--;
      else if (mx_r_due == 0) begin
        mx_rvalid <= 1;
        mx_rdata  <= mx_mem.exists(mx_r_addr >> 5) ? mx_mem[mx_r_addr>>5] : '0;
        mx_r_due = -1;
      end
    end
  end

  task automatic mem_hazard_test();
    logic [31:0] beat_x = LCNT_BASE + 32 * 77;
    logic [31:0] beat_y = LCNT_BASE + 32 * 78;
    logic [255:0] got;
    mx_hold_b = 1;
    @(negedge clk);
    mx_wr_addr  = beat_x + 8;
    mx_wr_data  = {8{32'hC0DE_0001}};
    mx_wr_valid = 1;
    @(posedge clk);
    while (!mx_wr_ready) @(posedge clk);
    @(negedge clk);
    mx_wr_valid = 0;
    // the read of the same beat is held while the response is outstanding
    mx_rd_addr  = beat_x;
    mx_rd_valid = 1;
    repeat (40) begin
      @(posedge clk);
      if (mx_rd_ready) fail("read of a beat accepted while its write waits for the response");
      if (mx_arvalid) fail("read issued while a write to its beat waits for the response");
    end
    if (mx_bvalid) fail("held write response given");
    // a read of another beat goes ahead
    @(negedge clk);
    mx_rd_addr = beat_y;
    @(posedge clk);
    if (!mx_rd_ready) fail("read of another beat held behind the write");
    @(negedge clk);
    mx_rd_addr = beat_x;
    repeat (10) @(posedge clk);
    if (mx_ar_addrs.size() != 1 || mx_ar_addrs[0] != beat_y)
      fail("only the read of the other beat may be issued");
    // release the response, then the held read goes out and sees the data
    @(negedge clk);
    mx_hold_b = 0;
    while (!mx_rd_ready) @(posedge clk);
    @(negedge clk);
    mx_rd_valid = 0;
    while (!(mx_rd_rsp_valid && mx_ar_addrs.size() == 2)) @(posedge clk);
    got = mx_rd_rsp_data;
    if (mx_ar_addrs[1] != beat_x) fail("held read not issued");
    if (mx_b_cycle < 0 || mx_ar_cycles[1] <= mx_b_cycle)
      fail($sformatf("held read issued in cycle %0d, write response in %0d", mx_ar_cycles[1], mx_b_cycle));
    if (got != {8{32'hC0DE_0001}}) fail("held read did not return the written data");
    $display("read behind a held write: response in cycle %0d, read issued in cycle %0d", mx_b_cycle,
             mx_ar_cycles[1]);
  endtask

  // test sequence

  int code;
  int tests_passed = 0;
  int beside_checks = 0;
  int cover_checks = 0;

  initial begin
    logic [31:0] sts;
    for (int i = 0; i < 6264 / 32 + 1; i++) csr_seed[i*32+:32] = $urandom;
    // memory holds garbage where the counters live until zeroed
    mem[(FCNT_BASE>>5)] = {8{32'h1234_5678}};
    mem[(FCNT_BASE>>5)+FCNT_BEATS-1] = {8{32'h1234_5678}};
    mem[(LCNT_BASE>>5)+1234] = {8{32'h1234_5678}};
    mem[(LCNT_BASE>>5)+LCNT_BEATS-1] = {8{32'h1234_5678}};
    mem[(FCNT_BASE>>5)+FCNT_BEATS] = 256'h77;  // just past the region, must survive

    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (5) @(posedge clk);
    if (s_cmd_tready) fail("command ready before initialisation");
    csr_upd_enable <= 1;

    mem_hazard_test();
    tests_passed++;

    // initialisation with counter zeroing
    init_table(0);
    if (zero_f != FCNT_BEATS || zero_l != LCNT_BEATS || zero_other != 0)
      fail($sformatf("zeroing wrote %0d/%0d/%0d beats", zero_f, zero_l, zero_other));
    if (mem.size() != 1 || mem[(FCNT_BASE>>5)+FCNT_BEATS] != 256'h77)
      fail("zeroing left the wrong memory contents");
    tests_passed++;

    // insert rate with a 100-cycle memory
    begin
      longint start;
      automatic int n = 0;
      mem_lat_min = 100;
      mem_lat_max = 100;
      csr_kick_limit <= 3;
      start = cycle;
      for (int i = 0; i < 12; i++) begin
        automatic route_t r = random_route();
        r.len = 24;
        r.fam = 0;
        r.prefix = {tops[0], 8'(i), 40'd0};
        route_cmd(OP_INS, r.fam, r.len, r.prefix, 100 + i, 0, 0, code);
        if (code == ST_OK && last_moves == 0) n++;
      end
      $display("12 inserts in %0d cycles (%0d per insert)", cycle - start, (cycle - start) / 12);
      if (n != 12) fail("rate test inserts did not all go in without relocation");
      if ((cycle - start) / 12 > 400) fail("inserts slower than one per 400 cycles");
      mem_lat_min = 1;
      mem_lat_max = 30;
      tests_passed++;
    end

    long_lookups = 1;

    // bad commands
    begin
      route_cmd(OP_INS, 0, 33, 64'd0, 1, 0, 0, code);
      route_cmd(OP_INS, 1, 65, 64'd0, 1, 0, 0, code);
      route_cmd(OP_INS, 0, 24, {32'h0A01_0001, 32'h0}, 1, 0, 0, code);
      route_cmd(OP_DEL, 0, 16, {32'h0A01_0000, 32'h1}, 1, 0, 0, code);
      route_cmd(OP_MOD, 1, 8, 64'h0180_0000_0000_0000, 1, 0, 0, code);
      route_cmd(0, 0, 8, 64'd0, 1, 0, 0, code);
      route_cmd(7, 0, 8, 64'd0, 1, 0, 0, code);
      send(make_cmd(OP_CLR, 0, 0, {61'd0, 3'd0} | (64'd1 << (3 + HT_BUCKET_AW)), 0, 0), sts);
      if (sts[19:16] != ST_BAD) fail("clear entry with a bucket beyond the table not refused");
      status_count[ST_BAD]++;
      tests_passed++;
    end

    // counter memory errors
    begin
      route_cmd(OP_INS, 1, 40, {16'h2001, 16'h0DB8, 8'h11, 24'h0}, 7, 1, 0, code);
      if (code != ST_MEM) fail("read error not reported");
      route_cmd(OP_INS, 1, 40, {16'h2001, 16'h0DB8, 8'h11, 24'h0}, 7, 0, 1, code);
      if (code != ST_MEM) fail("insert write error not reported");
      route_cmd(OP_INS, 1, 40, {16'h2001, 16'h0DB8, 8'h11, 24'h0}, 7, 0, 0, code);
      route_cmd(OP_DEL, 1, 40, {16'h2001, 16'h0DB8, 8'h11, 24'h0}, 7, 1, 0, code);
      if (code != ST_MEM) fail("delete read error not reported");
      route_cmd(OP_DEL, 1, 40, {16'h2001, 16'h0DB8, 8'h11, 24'h0}, 7, 0, 1, code);
      if (code != ST_MEM) fail("delete write error not reported");
      route_cmd(OP_DEL, 1, 40, {16'h2001, 16'h0DB8, 8'h11, 24'h0}, 7, 0, 0, code);
      if (code != ST_NOT_FOUND) fail("route kept after a delete with a write error");
      tests_passed++;
    end

    // saturation with counters preloaded at 14 and 15
    begin
      automatic logic [71:0] key = route_key(0, 28, {32'hC0A8_1230, 32'h0});
      automatic logic [86:0] h = h3(key);
      automatic int beat = fcnt_addr(key) >> 5;
      automatic int sat_before = sat_expected;
      automatic logic [255:0] d = 0;
      for (int j = 0; j < 64; j++) cnt_model[beat][j] = 0;
      cnt_model[beat][h[17+:6]] = 15;
      cnt_model[beat][h[23+:6]] = (h[23+:6] == h[17+:6]) ? 15 : 14;
      for (int j = 0; j < 64; j++) d[4*j+:4] = cnt_model[beat][j];
      mem[beat] = d;
      route_cmd(OP_INS, 0, 28, {32'hC0A8_1230, 32'h0}, 9, 0, 0, code);
      route_cmd(OP_INS, 0, 28, {32'hC0A8_1234, 32'h0} & ~(64'hFFFF_FFFF_FFFF_FFFF >> 28), 9, 0, 0,
                code);
      if (sat_expected == sat_before) fail("saturation case did not saturate");
      route_cmd(OP_DEL, 0, 28, {32'hC0A8_1230, 32'h0}, 9, 0, 0, code);
      tests_passed++;
    end

    // uncorrectable entries
    begin
      route_t r;
      logic [71:0] key, k2 = 0;
      int b, u, found_w;
      logic [31:0] s2;
      // a corrupted long route gives ECC_ERROR until clear entry removes it
      r.fam = 1;
      r.len = 48;
      r.prefix = {16'h2001, 32'hABCD_0001, 16'h0};
      route_cmd(OP_INS, r.fam, r.len, r.prefix, 55, 0, 0, code);
      key = route_key(r.fam, r.len, r.prefix);
      found_w = -1;
      foreach (ht[bb, uu, ww])
      if (found_w < 0 && ht[bb][uu][ww][0] && entry_key(ht[bb][uu][ww]) == key) begin
        b = bb;
        u = uu;
        found_w = ww;
      end
      ht_err[b][u][found_w] = 1;
      routes_nh.delete(key);
      route_cmd(OP_DEL, r.fam, r.len, r.prefix, 0, 0, 0, code);
      if (code != ST_ECC) fail("delete of a corrupted route not ECC_ERROR");
      // a clean route sharing the corrupted bucket is still modified
      foreach (routes_nh[k]) begin
        if (k2 == 0 && ((bank_a(
                k
            ) == b && bucket_a(
                k
            ) == u) || (bank_b(
                k
            ) == b && bucket_b(
                k
            ) == u)))
          k2 = k;
      end
      if (k2 != 0) begin
        route_cmd(OP_MOD, k2[71], k2[70:64], k2[63:0], 77, 0, 0, code);
        if (code != ST_OK) fail("modify beside a corrupted entry refused");
        beside_checks++;
      end
      route_cmd(OP_MOD, r.fam, r.len, r.prefix, 3, 0, 0, code);
      route_cmd(OP_INS, r.fam, r.len, r.prefix, 3, 0, 0, code);
      if (code != ST_ECC) fail("insert beside a corrupted entry not ECC_ERROR");
      // clear a clean way, then the corrupted one
      send(make_cmd(OP_CLR, 0, 0, {45'd0, 2'((found_w + 1) % 4), 14'(u), 3'(b)}, 0, 0), s2);
      if (s2[19:16] != (ht_err[b][u][(found_w+1)%4] ? ST_OK : ST_NOT_FOUND))
        fail("clear entry of a clean way");
      send(make_cmd(OP_CLR, 0, 0, {45'd0, 2'(found_w), 14'(u), 3'(b)}, 0, 0), s2);
      if (s2[19:16] != ST_OK || ht[b][u][found_w] != 0 || ht_err[b][u][found_w])
        fail("clear entry of a corrupted way");
      if (joined() != "I") fail($sformatf("clear entry wrote %s", joined()));
      // the route goes back in, its counts were never reduced
      route_cmd(OP_INS, r.fam, r.len, r.prefix, 56, 0, 0, code);
      if (code != ST_OK) fail("reinsert after clear entry");
      tests_passed++;
    end

    // an unreadable entry on the way to the cover stops a short delete
    begin
      automatic logic [71:0] key10 = route_key(0, 10, {12'h0B5, 52'h0});
      automatic int b = bank_a(key10), u = bucket_a(key10), pick = -1;
      logic [31:0] s3;
      route_cmd(OP_INS, 0, 8, {8'h0B, 56'h0}, 21, 0, 0, code);
      route_cmd(OP_INS, 0, 12, {12'h0B5, 52'h0}, 22, 0, 0, code);
      for (int w = 3; w >= 0; w--) begin
        if (!ht[b][u][w][0]) pick = w;
        else if (pick < 0 && entry_key(
                ht[b][u][w]
            ) > 0 && entry_key(
                ht[b][u][w]
            ) != route_key(
                0, 8, {8'h0B, 56'h0}
            ) && entry_key(
                ht[b][u][w]
            ) != route_key(
                0, 12, {12'h0B5, 52'h0}
            ) && entry_key(
                ht[b][u][w]
            ) [70:64] > 16)
          pick = w;
      end
      if (pick >= 0) begin
        if (ht[b][u][pick][0]) routes_nh.delete(entry_key(ht[b][u][pick]));
        ht_err[b][u][pick] = 1;
        route_cmd(OP_DEL, 0, 12, {12'h0B5, 52'h0}, 0, 0, 0, code);
        if (code != ST_ECC) fail("short delete past an unreadable cover candidate not ECC_ERROR");
        if (joined() != "") fail("short delete with ECC_ERROR wrote something");
        send(make_cmd(OP_CLR, 0, 0, {45'd0, 2'(pick), 14'(u), 3'(b)}, 0, 0), s3);
        if (s3[19:16] != ST_OK) fail("clear entry of an unreadable way");
        cover_checks++;
      end
      route_cmd(OP_DEL, 0, 12, {12'h0B5, 52'h0}, 0, 0, 0, code);
      if (code != ST_OK) fail("short delete with a cover");
      tests_passed++;
    end

    // parity repair of a filter word
    begin
      automatic logic [71:0] key = route_key(0, 24, {tops[0], 8'd3, 40'd0});
      automatic logic [86:0] h = h3(key);
      automatic int bank = h[4:0], word = h[5+:BF_WORD_AW];
      automatic logic [63:0] good = bfw[bank][word];
      bfw[bank][word] = good ^ 64'h1;
      @(posedge clk);
      bf_upd_perr_bank  <= bank;
      bf_upd_perr_word  <= word;
      bf_upd_perr_valid <= 1;
      @(posedge clk);
      while (!upd_bf_perr_ready) @(posedge clk);
      bf_upd_perr_valid <= 0;
      for (int t = 0; t < 5000 && bfw[bank][word] != good; t++) @(posedge clk);
      while (upd_csr_busy) @(posedge clk);
      if (bfw[bank][word] != good) fail("filter word not repaired from its counters");
      tests_passed++;
    end

    // random commands, a small kick limit now and then
    for (int i = 0; i < 800; i++) begin
      automatic route_t r = random_route();
      int op;
      if (i % 50 == 0) csr_kick_limit <= $urandom_range(0, 5);
      @(posedge clk);
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3, 4: op = OP_INS;
        5, 6, 7: op = OP_DEL;
        default: op = OP_MOD;
      endcase
      if (op != OP_INS && routes_nh.size() > 0 && $urandom_range(0, 3) != 0) begin
        automatic int pick = $urandom_range(0, routes_nh.size() - 1);
        foreach (routes_nh[k]) begin
          if (pick-- == 0) begin
            r.fam = k[71];
            r.len = k[70:64];
            r.prefix = k[63:0];
          end
        end
      end
      route_cmd(op, r.fam, r.len, r.prefix, $urandom_range(0, 20'hFFFFF), 0, 0, code);
    end
    tests_passed++;

    check_table();
    check_counters();
    check_index();
    if (sat_seen != sat_expected)
      fail($sformatf("saturations %0d, model %0d", sat_seen, sat_expected));
    repeat (10) @(posedge clk);
    if (stat_cmds != statuses)
      fail($sformatf("%0d status pulses for %0d statuses", stat_cmds, statuses));
    if (status_count[ST_FULL] == 0) fail("no TABLE_FULL seen");
    if (moves_total == 0) fail("no relocation seen");
    if (fence_checks == 0) fail("fence never checked");

    $display("routes installed %0d of %0d entries", routes_nh.size(), 32 * NBUCKET);

    // index repair: IPv4 and IPv6 entries with short and long routes under them
    begin
      route_cmd(OP_INS, 0, 8, {8'h0A, 56'd0}, 20'h00808, 0, 0, code);
      route_cmd(OP_INS, 0, 16, {tops[0], 48'd0}, 20'h01616, 0, 0, code);
      route_cmd(OP_INS, 0, 20, {tops[0], 4'h3, 44'd0}, 20'h02020, 0, 0, code);
      route_cmd(OP_INS, 0, 31, {tops[0], 15'h1234, 1'b0, 32'd0}, 20'h03131, 0, 0, code);
      fix_one(0, tops[0], "IPv4 /16 entry", 1, 1);
      route_cmd(OP_INS, 1, 12, {tops[3][15:4], 52'd0}, 20'h11212, 0, 0, code);
      route_cmd(OP_INS, 1, 40, {tops[3], 24'hABCDEF, 24'd0}, 20'h14040, 0, 0, code);
      route_cmd(OP_INS, 1, 64, {tops[3], 48'h0000_1234_5678}, 20'h16464, 0, 0, code);
      fix_one(1, tops[3], "IPv6 /16 entry", 1, 1);
      // the cover is shorter than /16, and an entry with nothing under it
      route_cmd(OP_DEL, 0, 16, {tops[0], 48'd0}, 0, 0, 0, code);
      fix_one(0, tops[0], "IPv4 entry under a shorter cover", 1, 1);
      fix_one(0, 16'h7E5A, "empty IPv4 entry", 0, 0);
      fix_one(1, 16'h7E5A, "empty IPv6 entry", 0, 0);
      check_index();
      check_counters();
      tests_passed++;
    end

    // a stale report costs a check and nothing else
    begin
      automatic int writes = fix_writes, checks = fix_checks, reads = reads_issued;
      automatic longint took;
      bad_q.push_back({1'b0, tops[1]});
      fix_settle(1000, took);
      if (fix_checks != checks + 1 || fix_writes != writes || reads_issued != reads)
        fail("stale report did more than a check");
      tests_passed++;
    end

    // a counter read error leaves the entry bad, and the retry rebuilds it
    begin
      automatic int writes = fix_writes;
      automatic longint fail_cycle, start = cycle, took;
      automatic bit stale_before;
      fail_read_at = reads_issued + 3;
      rd_beats.delete();
      break_entry(1, tops[3]);
      while (reads_issued <= fail_read_at) @(posedge clk);
      fail_cycle = cycle;
      while (upd_csr_busy) @(posedge clk);
      repeat (4) @(posedge clk);
      if (fix_writes != writes) fail("entry written after a counter read error");
      if (!idx_bad[1][tops[3]]) fail("entry not left bad after a counter read error");
      if (!upd_csr_cnt_stale) fail("counter-stale flag not set by a repair read error");
      fail_read_at = -1;
      while (fix_writes == writes && cycle - fail_cycle < 5000) @(posedge clk);
      if (fix_writes != writes + 1) fail("failed repair not retried");
      else if (fix_write_cycle - fail_cycle < 1024)
        fail($sformatf("retry after %0d cycles, before the 1,024-cycle wait", fix_write_cycle - fail_cycle));
      $display("read error in cycle %0d, retry wrote the entry %0d cycles later", fail_cycle - start,
               fix_write_cycle - fail_cycle);
      fix_settle(1000, took);
      check_fixed(1, tops[3], "entry after the retry");
      tests_passed++;
    end

    // an unreadable hash entry on the way down to the cover leaves the entry bad
    begin
      automatic int writes = fix_writes;
      automatic logic [15:0] top = 16'h5A5A;
      automatic int bank, bucket, way = -1, len;
      automatic longint start, took;
      // the first length from /16 down with a free way in one of its buckets
      for (len = 16; len > 0 && way < 0; len--) begin
        automatic logic [71:0] k = route_key(0, len, {top, 48'd0});
        for (int side = 0; side < 2 && way < 0; side++) begin
          bank   = side ? bank_b(k) : bank_a(k);
          bucket = side ? bucket_b(k) : bucket_a(k);
          for (int w = 0; w < 4; w++)
          if (way < 0 && !ht[bank][bucket][w][0] && !ht_err[bank][bucket][w]) way = w;
        end
      end
      if (way < 0) fail("no free way for the hash error");
      else begin
        ht_err[bank][bucket][way] = 1;
        break_entry(0, top);
        start = cycle;
        while (upd_csr_busy || bad_q.size() != 0 || cycle - start < 4) @(posedge clk);
        if (fix_writes != writes || !idx_bad[0][top]) fail("entry rebuilt past an unreadable hash entry");
        // clear entry mends the way, then the retry finds the cover
        ht_err[bank][bucket][way] = 0;
        ht[bank][bucket][way] = '0;
        while (fix_writes == writes && cycle - start < 5000) @(posedge clk);
        fix_settle(1000, took);
        check_fixed(0, top, "entry after the hash error");
        if (cycle - start < 1024) fail("hash-error retry came before its wait");
      end
      tests_passed++;
    end

    // parity reports that keep coming hold off neither commands nor index repairs;
    // two words take turns, so discarding a repeat of the last word does not help
    begin
      automatic logic [86:0] h = h3(route_key(0, 24, {tops[0], 8'd3, 40'd0}));
      automatic logic [86:0] h2 = h3(route_key(1, 40, {tops[3], 24'h00BEEF, 24'd0}));
      automatic int rewrites = parity_rewrites, writes = fix_writes, done_cmds = 0;
      automatic longint start = cycle, took;
      automatic bit stuck = 1;
      mem_lat_min = 100;
      mem_lat_max = 100;
      fork
        begin
          bf_upd_perr_valid <= 1;
          while (stuck) begin
            bf_upd_perr_bank <= (cycle % 2) ? h[4:0] : h2[4:0];
            bf_upd_perr_word <= (cycle % 2) ? h[5+:BF_WORD_AW] : h2[5+:BF_WORD_AW];
            @(posedge clk);
          end
          bf_upd_perr_valid <= 0;
        end
        begin
          for (int i = 0; i < 8; i++) begin
            route_cmd(i % 2 ? OP_DEL : OP_INS, 0, 28, {tops[2], 12'(i), 36'd0}, 20'h0AB00 + i, 0, 0, code);
            done_cmds++;
          end
          // with no command waiting, index repairs still get their turns
          break_entry(0, tops[2]);
          break_entry(1, tops[0]);
          while (fix_writes < writes + 2 && cycle - start < 100000) @(posedge clk);
          stuck = 0;
        end
      join
      fix_settle(20000, took);
      $display("stuck parity report: %0d commands and %0d repairs in %0d cycles, %0d rewrites",
               done_cmds, fix_writes - writes, cycle - start, parity_rewrites - rewrites);
      if (done_cmds != 8) fail("commands starved by a stuck parity report");
      if (fix_writes != writes + 2) fail("index repairs starved by a stuck parity report");
      if (parity_rewrites == rewrites) fail("stuck word never rewritten");
      if (jobs_while_waiting_max != 1) fail("no background job seen ahead of a waiting command");
      check_fixed(0, tops[2], "repair beside a stuck parity report");
      check_fixed(1, tops[0], "second repair beside a stuck parity report");
      mem_lat_min = 1;
      mem_lat_max = 30;
      tests_passed++;
    end

    // a command arriving during a repair waits for it, and takes turns with reports
    begin
      automatic longint took;
      automatic int writes = fix_writes;
      fork
        begin
          break_entry(0, tops[1]);
          break_entry(1, tops[2]);
          break_entry(0, tops[2]);
        end
        begin
          repeat (3) @(posedge clk);
          route_cmd(OP_INS, 0, 24, {tops[1], 8'h77, 40'd0}, 20'h02424, 0, 0, code);
        end
      join
      if (cmd_accept_cycle < fix_write_cycle && fix_writes == writes)
        fail("command accepted before the repair it arrived during");
      if (fix_writes - writes > 1) fail($sformatf("%0d repairs ran ahead of a waiting command", fix_writes - writes));
      fix_settle(20000, took);
      if (fix_writes != writes + 3) fail($sformatf("%0d of 3 repairs done", fix_writes - writes));
      check_fixed(0, tops[1], "entry repaired around a command");
      check_fixed(1, tops[2], "second queued entry");
      check_fixed(0, tops[2], "third queued entry");
      check_index();
      if (fix_fence_checks == 0) fail("repair write fence never checked");
      tests_passed++;
    end

    // initialisation requested while a command runs: the command finishes first
    begin
      automatic route_t r = random_route();
      automatic int seen_before = statuses;
      r.fam = 1;
      r.len = 56;
      r.prefix = {tops[3], 40'h0A_0B0C_0D0E, 8'h00};
      fork
        route_cmd(OP_INS, r.fam, r.len, r.prefix, 5, 0, 0, code);
        begin
          repeat (20) @(posedge clk);
          init_table(1);
        end
      join
      if (statuses != seen_before + 1) fail("command lost to initialisation");
      foreach (ht[b, u, w]) if (ht[b][u][w] != 0) fail("table not empty after initialisation");
      tests_passed++;
    end

    // reset in the middle of a command
    begin
      s_cmd_tdata  <= make_cmd(OP_INS, 0, 20, {tops[1], 4'h5, 44'h0}, 9, 16'hBEEF);
      s_cmd_tvalid <= 1;
      @(posedge clk);
      while (!s_cmd_tready) @(posedge clk);
      s_cmd_tvalid <= 0;
      repeat ($urandom_range(5, 60)) @(posedge clk);
      rst_n <= 0;
      repeat (2) @(posedge clk);
      if (s_cmd_tready || m_sts_tvalid || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || upd_prb_req ||
          upd_bf_wr_req || upd_idx_op_req || upd_bf_init_req || upd_prb_init_req || upd_csr_init_done)
        fail("outputs active in reset");
      rst_n <= 1;
      repeat (20) @(posedge clk);
      if (s_cmd_tready || m_sts_tvalid) fail("engine active after reset without initialisation");
      statuses = 0;
      init_table(1);
      // the lost insert may have written its counts before the reset; they stay
      begin
        automatic logic [71:0] lost = route_key(0, 20, {tops[1], 4'h5, 44'h0});
        automatic int la = lcnt_addr(lost), fb = fcnt_addr(lost) >> 5;
        automatic logic [255:0] d = mem_read(la >> 5);
        lcnt_model[la] = d[(la%32)*8+:32];
        d = mem_read(fb);
        for (int j = 0; j < 64; j++) cnt_model[fb][j] = d[4*j+:4];
      end
      // the lost command never returns a status, the next ones do
      route_cmd(OP_INS, 0, 20, {tops[1], 4'h5, 44'h0}, 9, 0, 0, code);
      if (code != ST_OK) fail("insert after reset");
      route_cmd(OP_DEL, 0, 20, {tops[1], 4'h5, 44'h0}, 9, 0, 0, code);
      if (code != ST_OK) fail("delete after reset");
      tests_passed++;
    end

    $display(
        "statuses OK %0d EXISTS %0d NOT_FOUND %0d TABLE_FULL %0d BAD_CMD %0d MEM_ERROR %0d ECC_ERROR %0d",
        status_count[0], status_count[1], status_count[2], status_count[3], status_count[4],
        status_count[5], status_count[6]);
    $display(
        "relocations by chain length %0d %0d %0d, clean matches beside bad entries %0d, cover aborts %0d",
        moves_hist[1], moves_hist[2], moves_hist[3], beside_checks, cover_checks);
    $display("relocations %0d, saturations %0d, fence checks %0d, bucket writes %0d", moves_total,
             sat_seen, fence_checks, ht_writes);
    if (errors == 0) $display("PASS");
    else $error("FAIL with %0d errors", errors);
    $finish;
  end

endmodule
