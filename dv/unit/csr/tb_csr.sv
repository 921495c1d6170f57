// Register file unit test: map, access types, seed window, error log,
// statistics and interrupt, against the testbench's own register table
`timescale 1ns / 1ps
module tb;

  import "DPI-C" function int jl_hdr_reg_count();
  import "DPI-C" function int jl_hdr_reg_offset(input int i);
  import "DPI-C" function int jl_hdr_reg_reset(input int i);
  import "DPI-C" function int jl_hdr_reg_mask(input int i);
  import "DPI-C" function int jl_hdr_stat_count();
  import "DPI-C" function int jl_hdr_stat_offset(input int i);
  import "DPI-C" function int jl_hdr_field_count();
  import "DPI-C" function int jl_hdr_field(input int i);

  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

  // register table from the specification
  typedef enum int {
    RO,
    RW,
    W1C,
    WO,
    CLR
  } access_t;
  typedef struct {
    string           name;
    logic [11:0]     addr;
    logic [31:0]     reset;
    access_t access;
    logic [31:0]     mask;
  } reg_t;

  reg_t regs[20];
  initial begin
    regs[0]  = '{"ID", 12'h000, 32'h4A4C504D, RO, 0};
    regs[1]  = '{"VERSION", 12'h004, 32'h00010000, RO, 0};
    regs[2]  = '{"CTRL", 12'h008, 0, RW, 32'h0000000B};
    regs[3]  = '{"STATUS", 12'h00C, 0, RO, 0};
    regs[4]  = '{"ERR_STATUS", 12'h010, 0, W1C, 0};
    regs[5]  = '{"ERR_IRQ_EN", 12'h014, 0, RW, 32'h000000FF};
    regs[6]  = '{"DEFAULT_NH_V4", 12'h018, 0, RW, 32'h000FFFFF};
    regs[7]  = '{"DEFAULT_NH_V6", 12'h01C, 0, RW, 32'h000FFFFF};
    regs[8]  = '{"WRITE_SHARE", 12'h020, 16, RW, 32'h000000FF};
    regs[9]  = '{"KICK_LIMIT", 12'h024, 3, RW, 32'h0000003F};
    regs[10] = '{"PROBE_POOL", 12'h028, 512, RW, 32'h000007FF};
    regs[11] = '{"FCNT_BASE", 12'h02C, 0, RW, 32'hFFFFFFE0};
    regs[12] = '{"LCNT_BASE", 12'h030, 32'h00400000, RW, 32'hFFFFFF00};
    regs[13] = '{"LKP_LIMIT", 12'h034, 24, RW, 32'h000000FF};
    regs[14] = '{"SEED_ROW", 12'h040, 0, RW, 32'h0000007F};
    regs[15] = '{"LOG_COUNT", 12'h060, 0, RO, 0};
    regs[16] = '{"LOG_OVERFLOW", 12'h064, 0, CLR, 0};
    regs[17] = '{"LOG_WORD0", 12'h068, 0, RO, 0};
    regs[18] = '{"LOG_WORD1", 12'h06C, 0, RO, 0};
    regs[19] = '{"STAT_CTRL", 12'h080, 0, WO, 0};
  end

  localparam A_ID = 12'h000;
  localparam A_CTRL = 12'h008;
  localparam A_STATUS = 12'h00C;
  localparam A_ERR_STATUS = 12'h010;
  localparam A_ERR_IRQ_EN = 12'h014;
  localparam A_NH_V4 = 12'h018;
  localparam A_NH_V6 = 12'h01C;
  localparam A_WRITE_SHARE = 12'h020;
  localparam A_KICK_LIMIT = 12'h024;
  localparam A_PROBE_POOL = 12'h028;
  localparam A_FCNT_BASE = 12'h02C;
  localparam A_LCNT_BASE = 12'h030;
  localparam A_LKP_LIMIT = 12'h034;
  localparam A_SEED_ROW = 12'h040;
  localparam A_SEED_DATA0 = 12'h044;
  localparam A_SEED_DATA1 = 12'h048;
  localparam A_SEED_DATA2 = 12'h04C;
  localparam A_LOG_COUNT = 12'h060;
  localparam A_LOG_OVERFLOW = 12'h064;
  localparam A_LOG_WORD0 = 12'h068;
  localparam A_LOG_WORD1 = 12'h06C;
  localparam A_STAT_CTRL = 12'h080;
  localparam A_STAT_FIRST = 12'h100;
  localparam STATS = 37;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #1 rst_n = 1'b0;
  always #5 clk = ~clk;

  // AXI4-Lite
  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [11:0] awaddr, araddr;
  logic [31:0] wdata, rdata;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;

  // configuration outputs
  logic csr_lkp_enable, csr_upd_enable, csr_init_start, csr_init_skip_cnt;
  logic [19:0] csr_default_nh_v4, csr_default_nh_v6;
  logic [ 7:0] csr_write_share;
  logic [ 5:0] csr_kick_limit;
  logic [10:0] csr_probe_pool;
  logic [ 7:0] csr_lkp_limit;
  logic [31:0] csr_fcnt_base, csr_lcnt_base;
  logic [6263:0] csr_seed;
  logic irq;

  // engine state and events
  logic init_busy, init_done, eng_busy, cnt_stale;
  logic err_valid[4];
  logic [63:0] err_rec[4];
  logic [1:0] idx_drop_corr, idx_drop_uncorr;
  logic [4:0] prb_drop_corr, prb_drop_uncorr;
  logic [5:0] bf_drops;
  logic st_accept, st_hold, st_slot, st_credit, st_buf, st_rsp, st_long, st_cmd;
  logic [1:0] st_bypass;
  logic [6:0] st_queries, st_positives;
  logic [1:0] st_probes, st_misses, st_kind;
  logic [3:0] st_opcode, st_code;
  logic [5:0] st_moves;
  logic [2:0] st_sat;
  logic st_rebuild;

  jl_csr dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_axil_awvalid       (awvalid),
      .s_axil_awready       (awready),
      .s_axil_awaddr        (awaddr),
      .s_axil_awprot        (3'd0),
      .s_axil_wvalid        (wvalid),
      .s_axil_wready        (wready),
      .s_axil_wdata         (wdata),
      .s_axil_wstrb         (wstrb),
      .s_axil_bvalid        (bvalid),
      .s_axil_bready        (bready),
      .s_axil_bresp         (bresp),
      .s_axil_arvalid       (arvalid),
      .s_axil_arready       (arready),
      .s_axil_araddr        (araddr),
      .s_axil_arprot        (3'd0),
      .s_axil_rvalid        (rvalid),
      .s_axil_rready        (rready),
      .s_axil_rdata         (rdata),
      .s_axil_rresp         (rresp),
      .csr_lkp_enable       (csr_lkp_enable),
      .csr_upd_enable       (csr_upd_enable),
      .csr_init_start       (csr_init_start),
      .csr_init_skip_cnt    (csr_init_skip_cnt),
      .csr_default_nh_v4    (csr_default_nh_v4),
      .csr_default_nh_v6    (csr_default_nh_v6),
      .csr_write_share      (csr_write_share),
      .csr_kick_limit       (csr_kick_limit),
      .csr_probe_pool       (csr_probe_pool),
      .csr_lkp_limit        (csr_lkp_limit),
      .csr_fcnt_base        (csr_fcnt_base),
      .csr_lcnt_base        (csr_lcnt_base),
      .csr_seed             (csr_seed),
      .upd_csr_init_busy    (init_busy),
      .upd_csr_init_done    (init_done),
      .upd_csr_busy         (eng_busy),
      .upd_csr_cnt_stale    (cnt_stale),
      .idx_err_valid        (err_valid[0]),
      .idx_err_rec          (err_rec[0]),
      .idx_err_drop_corr    (idx_drop_corr),
      .idx_err_drop_uncorr  (idx_drop_uncorr),
      .bf_err_drops         (bf_drops),
      .bf_err_valid         (err_valid[1]),
      .bf_err_rec           (err_rec[1]),
      .prb_err_valid        (err_valid[2]),
      .prb_err_rec          (err_rec[2]),
      .prb_err_drop_corr    (prb_drop_corr),
      .prb_err_drop_uncorr  (prb_drop_uncorr),
      .upd_err_valid        (err_valid[3]),
      .upd_err_rec          (err_rec[3]),
      .req_stat_accept      (st_accept),
      .req_stat_hold        (st_hold),
      .req_stat_stall_slot  (st_slot),
      .req_stat_stall_credit(st_credit),
      .req_stat_stall_buf   (st_buf),
      .bf_stat_queries      (st_queries),
      .bf_stat_positives    (st_positives),
      .bf_stat_bypass       (st_bypass),
      .prb_stat_probes      (st_probes),
      .prb_stat_misses      (st_misses),
      .rob_stat_rsp         (st_rsp),
      .rob_stat_kind        (st_kind),
      .rob_stat_long        (st_long),
      .upd_stat_cmd         (st_cmd),
      .upd_stat_opcode      (st_opcode),
      .upd_stat_code        (st_code),
      .upd_stat_moves       (st_moves),
      .upd_stat_sat         (st_sat),
      .upd_stat_rebuild     (st_rebuild),
      .irq                  (irq)
  );

  int errors = 0;
  int checks = 0;
  int init_pulses = 0;

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", msg);
    end
  endtask

  always @(posedge clk) if (rst_n && csr_init_start) init_pulses++;

  // AXI4-Lite manager, address and data in a random order
  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp, input int order = -1);
    int mode;
    mode = (order < 0) ? $urandom_range(2) : order;
    fork
      begin
        if (mode == 1) repeat ($urandom_range(1, 3)) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = addr;
        do @(posedge clk); while (!awready);
        @(negedge clk);
        awvalid = 1'b0;
        awaddr  = 'x;
      end
      begin
        if (mode == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        do @(posedge clk); while (!wready);
        @(negedge clk);
        wvalid = 1'b0;
        wdata  = 'x;
        wstrb  = 'x;
      end
      begin
        repeat ($urandom_range(0, 4)) @(negedge clk);
        bready = 1'b1;
        do @(posedge clk); while (!bvalid);
        resp = bresp;
        @(negedge clk);
        bready = 1'b0;
      end
    join
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    arvalid = 1'b1;
    araddr  = addr;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 'x;
    repeat ($urandom_range(0, 3)) @(negedge clk);
    rready = 1'b1;
    do @(posedge clk); while (!rvalid);
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data,
                    input logic [1:0] exp_resp = OKAY, input logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    axil_write(addr, data, strb, resp);
    check(resp === exp_resp, $sformatf(
          "write %03h: response %0d, expected %0d", addr, resp, exp_resp));
  endtask

  task automatic rd_expect(input logic [11:0] addr, input logic [31:0] exp,
                           input logic [1:0] exp_resp = OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    axil_read(addr, data, resp);
    check(resp === exp_resp, $sformatf("read %03h: response %0d, expected %0d", addr, resp, exp_resp
          ));
    check(data === exp, $sformatf("read %03h: %08h, expected %08h", addr, data, exp));
  endtask

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old_value[b*8+:8] = new_value[b*8+:8];
    return old_value;
  endfunction

  // the value a register holds after a write of value
  function automatic logic [31:0] stored(input logic [11:0] addr, input logic [31:0] value);
    if (addr == A_PROBE_POOL && value[10:0] > 512) return 32'd512;
    if (addr == A_LKP_LIMIT && value[7:0] > 128) return 32'd128;
    return value;
  endfunction

  // Seed reset table, from the generator's definition with the fixed bank
  // bits in force. The bank bits of the programmed prefix rows below the top
  // 16 are only required to be linearly independent, so we take them from
  // the default table and check that.
  logic [86:0] seed_model[72];
  function automatic logic [63:0] xorshift(input logic [63:0] state);
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state;
  endfunction

  function automatic bit spread_row(int row);
    return row < 48 && jl_tb_fmt_pkg::seed_bank_fixed(row) < 0;
  endfunction

  task automatic seed_model_reset();
    jl_tb_fmt_pkg::seed_rows_t default_rows;
    logic [ 63:0] state;
    logic [127:0] value;
    default_rows = jl_tb_fmt_pkg::seed_default_rows();
    state = 64'h4A554E4541554C50;
    for (int r = 0; r < 72; r++) begin
      for (int h = 0; h < 2; h++) begin
        state = xorshift(state);
        value = {value[63:0], state};
      end
      if (spread_row(r)) value[4:0] = default_rows[r][4:0];
      seed_model[r] = jl_tb_fmt_pkg::seed_in_force(r, value[86:0]);
    end
  endtask

  // every combination of the spread rows' bank bits gives a different bank
  task automatic check_spread_rows();
    bit [31:0] seen;
    int rows[$];
    for (int r = 0; r < 72; r++) if (spread_row(r)) rows.push_back(r);
    seen = 0;
    for (int combo = 0; combo < (1 << rows.size()); combo++) begin
      logic [4:0] bank = 0;
      foreach (rows[i]) if (combo[i]) bank ^= seed_model[rows[i]][4:0];
      seen[bank] = 1'b1;
    end
    check(rows.size() == 5, $sformatf("%0d prefix rows below the top 16 with programmed bank bits", rows.size()));
    check(seen == '1, $sformatf("bank bits of the spread rows are not linearly independent (banks reached %h)", seen));
  endtask

  task automatic check_seed_vector(input string when);
    for (int r = 0; r < 72; r++) begin
      check(csr_seed[r*87+:87] === seed_model[r], $sformatf(
            "%s: seed row %0d is %h, expected %h", when, r, csr_seed[r*87+:87], seed_model[r]));
    end
  endtask

  // statistics model
  longint unsigned stat_model[STATS];

  function automatic int rec_class(input logic [63:0] rec);
    // 0 idx corr, 1 idx uncorr, 2 ht corr, 3 ht uncorr, 4 parity, 5 mem, -1 none
    logic [3:0] ram, kind;
    ram  = rec[19:16];
    kind = rec[23:20];
    if (kind == 3) return 4;
    if (kind == 4 || kind == 5) return 5;
    if ((ram == 0 || ram == 1) && kind == 1) return 0;
    if ((ram == 0 || ram == 1) && kind == 2) return 1;
    if (ram == 3 && kind == 1) return 2;
    if (ram == 3 && kind == 2) return 3;
    return -1;
  endfunction

  function automatic logic [63:0] random_rec(input int cls);
    logic [63:0] rec;
    rec = {$urandom, $urandom};
    rec[31:28] = 0;
    rec[15:8] = 0;
    case (cls)
      0: begin
        rec[19:16] = $urandom_range(1);
        rec[23:20] = 1;
      end
      1: begin
        rec[19:16] = $urandom_range(1);
        rec[23:20] = 2;
      end
      2: begin
        rec[19:16] = 3;
        rec[23:20] = 1;
      end
      3: begin
        rec[19:16] = 3;
        rec[23:20] = 2;
      end
      4: begin
        rec[19:16] = 2;
        rec[23:20] = 3;
      end
      default: begin
        rec[19:16] = 4;
        rec[23:20] = 4 + $urandom_range(1);
      end
    endcase
    return rec;
  endfunction

  task automatic idle_events();
    for (int k = 0; k < 4; k++) err_valid[k] = 1'b0;
    idx_drop_corr = 0;
    idx_drop_uncorr = 0;
    prb_drop_corr = 0;
    prb_drop_uncorr = 0;
    bf_drops = 0;
    st_accept = 0;
    st_hold = 0;
    st_slot = 0;
    st_credit = 0;
    st_buf = 0;
    st_bypass = 0;
    st_rsp = 0;
    st_long = 0;
    st_cmd = 0;
    st_rebuild = 0;
    st_queries = 0;
    st_positives = 0;
    st_probes = 0;
    st_misses = 0;
    st_kind = 0;
    st_opcode = 0;
    st_code = 0;
    st_moves = 0;
    st_sat = 0;
  endtask

  // one cycle of random events, applied to the model as the design samples them
  task automatic random_events(input bit with_errors);
    idle_events();
    st_accept = $urandom_range(1);
    st_hold = $urandom_range(1);
    st_slot = $urandom_range(1);
    st_credit = $urandom_range(1);
    st_buf = $urandom_range(1);
    st_bypass = 2'($urandom_range(2));
    st_queries = $urandom_range(127);
    st_positives = $urandom_range(127);
    st_probes = $urandom_range(2);
    st_misses = $urandom_range(2);
    st_rsp = $urandom_range(1);
    st_kind = $urandom_range(2);
    st_long = $urandom_range(1);
    st_cmd = ($urandom_range(3) == 0);
    st_opcode = $urandom_range(6);
    st_code = $urandom_range(7);
    st_moves = (st_cmd && st_opcode == 1) ? $urandom_range(63) : 0;
    st_sat = $urandom_range(7) == 0 ? $urandom_range(1, 7) : 0;
    st_rebuild = $urandom_range(3) == 0;
    // at most 2 of the index's 3 errors and 19 of the hash table's 20 go unlogged
    if ($urandom_range(3) == 0) begin
      idx_drop_corr   = 2'($urandom_range(2));
      idx_drop_uncorr = 2'($urandom_range(2 - idx_drop_corr));
    end
    if ($urandom_range(3) == 0) begin
      prb_drop_corr   = 5'($urandom_range(19));
      prb_drop_uncorr = 5'($urandom_range(19 - prb_drop_corr));
    end
    bf_drops = ($urandom_range(7) == 0) ? 6'($urandom_range(63, 1)) : 6'd0;
    if (with_errors) begin
      for (int k = 0; k < 4; k++) begin
        err_valid[k] = $urandom_range(5) == 0;
        err_rec[k]   = random_rec($urandom_range(5));
      end
    end

    stat_model[0] += st_accept;
    stat_model[1] += st_rsp;
    stat_model[2] += st_rsp && st_kind == 1 && !st_long;
    stat_model[3] += st_rsp && st_kind == 1 && st_long;
    stat_model[4] += st_rsp && st_kind == 0;
    stat_model[5] += st_rsp && st_kind == 2;
    stat_model[6] += st_queries;
    stat_model[7] += st_positives;
    stat_model[8] += st_probes;
    stat_model[9] += st_misses;
    stat_model[10] += st_hold;
    stat_model[11] += st_slot;
    stat_model[12] += st_credit;
    stat_model[13] += st_buf;
    if (st_cmd) begin
      case (st_opcode)
        1: stat_model[14]++;
        2: stat_model[15]++;
        3: stat_model[16]++;
        default: stat_model[17]++;
      endcase
      if (st_code <= 6) stat_model[18+st_code]++;
      if (st_opcode == 1) begin
        stat_model[25] += st_moves;
        if (st_moves > stat_model[26]) stat_model[26] = st_moves;
      end
    end
    stat_model[27] += st_sat;
    for (int k = 0; k < 4; k++) begin
      if (err_valid[k] && rec_class(err_rec[k]) >= 0) stat_model[28+rec_class(err_rec[k])]++;
    end
    stat_model[28] += idx_drop_corr;
    stat_model[29] += idx_drop_uncorr;
    stat_model[30] += prb_drop_corr;
    stat_model[31] += prb_drop_uncorr;
    stat_model[32] += bf_drops;
    stat_model[34] += st_bypass;
    stat_model[35] += idx_drop_corr + idx_drop_uncorr + prb_drop_corr + prb_drop_uncorr + bf_drops;
    stat_model[36] += st_rebuild;
  endtask

  task automatic check_stats(input string when);
    int errors_before;
    errors_before = errors;
    for (int i = 0; i < STATS; i++) begin
      rd_expect(A_STAT_FIRST + 12'(4 * i), stat_model[i][31:0]);
    end
    if (errors != errors_before) $display("statistics check failed %s", when);
  endtask

  task automatic push_records(input logic [3:0] sources, input logic [63:0] recs[4]);
    @(negedge clk);
    for (int k = 0; k < 4; k++) begin
      err_valid[k] = sources[k];
      err_rec[k]   = recs[k];
    end
    @(negedge clk);
    for (int k = 0; k < 4; k++) err_valid[k] = 1'b0;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    seed_model_reset();
    for (int i = 0; i < STATS; i++) stat_model[i] = 0;
  endtask

  logic [31:0] value;
  logic [1:0] resp;
  logic [63:0] log_model[$];
  logic [63:0] recs[4];
  logic [11:0] holes[8] = '{12'h038, 12'h03C, 12'h050, 12'h05C, 12'h070, 12'h084, 12'h0FC, 12'h194};
  int fields[31];
  int limit_writes[8] = '{0, 7, 8, 9, 127, 128, 129, 255};
  int limit_acts[8] = '{8, 8, 8, 9, 127, 128, 128, 128};
  int first_rows[7] = '{0, 71, 48, 47, 64, 69, 70};

  initial begin
    awvalid = 0;
    wvalid = 0;
    bready = 0;
    arvalid = 0;
    rready = 0;
    init_busy = 0;
    init_done = 0;
    eng_busy = 0;
    cnt_stale = 0;
    idle_events();
    seed_model_reset();
    for (int i = 0; i < STATS; i++) stat_model[i] = 0;

    // outputs low in reset, and an access presented as reset ends is held and completed
    repeat (2) @(negedge clk);
    check(!awready && !wready && !arready && !bvalid && !rvalid, "handshake outputs high in reset");
    fork
      begin
        logic [1:0] r;
        axil_write(A_NH_V4, 32'h00054321, 4'hF, r, 2);
        check(r === OKAY, "write presented at reset release failed");
      end
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
    join
    rd_expect(A_NH_V4, 32'h00054321);
    apply_reset();

    // reset values of the specification's table
    foreach (regs[i]) rd_expect(regs[i].addr, regs[i].reset);
    rd_expect(A_SEED_DATA0, seed_model[0][31:0]);
    rd_expect(A_SEED_DATA1, seed_model[0][63:32]);
    rd_expect(A_SEED_DATA2, {9'd0, seed_model[0][86:64]});
    check_seed_vector("reset");
    check_spread_rows();
    check(
        csr_default_nh_v4 == 0 && csr_write_share == 16 && csr_kick_limit == 3 && csr_probe_pool == 512 &&
          csr_lkp_limit == 24 && csr_fcnt_base == 0 && csr_lcnt_base == 32'h00400000 && !csr_lkp_enable && !csr_upd_enable &&
          !irq,
        "configuration outputs after reset");

    // the software header agrees with the table and with the design
    check(jl_hdr_reg_count() == $size(regs), "header register count");
    foreach (regs[i]) begin
      check(jl_hdr_reg_offset(i) == regs[i].addr, $sformatf(
            "header offset of %s is %03h, expected %03h",
            regs[i].name,
            jl_hdr_reg_offset(
                i
            ),
            regs[i].addr
            ));
      check(jl_hdr_reg_reset(i) == regs[i].reset, $sformatf(
            "header reset of %s is %08h, expected %08h",
            regs[i].name,
            jl_hdr_reg_reset(
                i
            ),
            regs[i].reset
            ));
      check(jl_hdr_reg_mask(i) == regs[i].mask, $sformatf("header mask of %s", regs[i].name));
      rd_expect(12'(jl_hdr_reg_offset(i)), jl_hdr_reg_reset(i));
    end
    check(jl_hdr_stat_count() == STATS, "header statistics count");
    for (int i = 0; i < STATS; i++) begin
      check(jl_hdr_stat_offset(i) == A_STAT_FIRST + 4 * i, $sformatf(
            "header statistics offset %0d", i));
    end
    begin
      fields = '{
          1,
          2,
          4,
          8,
          1,
          2,
          4,
          8,
          1,
          2,
          4,
          8,
          16,
          32,
          64,
          128,
          1,
          72,
          87,
          16,
          37,
          2,
          3,
          48,
          512,
          8,
          128,
          A_SEED_DATA0,
          A_SEED_DATA1,
          A_SEED_DATA2,
          32'h007FFFFF
      };
      check(jl_hdr_field_count() == $size(fields), "header field count");
      foreach (fields[i])
      check(jl_hdr_field(i) == fields[i], $sformatf("header field %0d is %0h", i, jl_hdr_field(i)));
    end

    // read-write registers hold exactly their bits
    foreach (regs[i]) begin
      if (regs[i].access == RW) begin
        wr(regs[i].addr, 32'hFFFFFFFF);
        rd_expect(regs[i].addr, stored(regs[i].addr, regs[i].mask));
        wr(regs[i].addr, 32'h00000000);
        rd_expect(regs[i].addr, 32'h0);
      end
    end
    check(init_pulses == 1, $sformatf("%0d init pulses for one INIT write", init_pulses));

    // clamped values act at their limits
    wr(A_WRITE_SHARE, 1);
    check(csr_write_share == 2, "write share below 2");
    rd_expect(A_WRITE_SHARE, 1);
    wr(A_KICK_LIMIT, 40);
    check(csr_kick_limit == 3, "kick limit above 3");
    wr(A_KICK_LIMIT, 2);
    check(csr_kick_limit == 2, "kick limit 2");
    wr(A_PROBE_POOL, 47);
    check(csr_probe_pool == 48, "probe pool below 48");
    wr(A_PROBE_POOL, 700);
    check(csr_probe_pool == 512, "probe pool 700 stores 512");
    rd_expect(A_PROBE_POOL, 512);
    wr(A_PROBE_POOL, 513);
    rd_expect(A_PROBE_POOL, 512);
    wr(A_PROBE_POOL, 512);
    check(csr_probe_pool == 512, "probe pool 512");
    wr(A_PROBE_POOL, 511);
    check(csr_probe_pool == 511, "probe pool 511");
    rd_expect(A_PROBE_POOL, 511);
    wr(A_PROBE_POOL, 32'h0000_0C00, OKAY, 4'b0010);
    rd_expect(A_PROBE_POOL, 512);
    // the limit reaches its output a cycle after the register
    foreach (limit_writes[n]) begin
      wr(A_LKP_LIMIT, limit_writes[n]);
      rd_expect(A_LKP_LIMIT, stored(A_LKP_LIMIT, limit_writes[n]));
      check(csr_lkp_limit == limit_acts[n], $sformatf(
            "lookup limit %0d acts as %0d", limit_writes[n], csr_lkp_limit));
    end
    wr(A_LKP_LIMIT, 40);
    wr(A_LKP_LIMIT, 32'h0000_0100, OKAY, 4'b0010);
    rd_expect(A_LKP_LIMIT, 40);
    wr(A_FCNT_BASE, 32'h1234567F);
    check(csr_fcnt_base == 32'h12345660, "counter base alignment");
    wr(A_LCNT_BASE, 32'hFEDCBA98);
    check(csr_lcnt_base == 32'hFEDCBA00, "length count base alignment");

    // read-only registers ignore writes
    foreach (regs[i]) begin
      if (regs[i].access == RO && regs[i].addr != A_LOG_WORD1) begin
        wr(regs[i].addr, 32'hFFFFFFFF);
        rd_expect(regs[i].addr, regs[i].reset);
      end
    end
    rd_expect(A_STAT_CTRL, 0);

    // byte strobes on every byte-wide register
    for (int n = 0; n < 40; n++) begin
      int i;
      logic [31:0] old_value, data;
      logic [3:0] strb;
      i = 5 + $urandom_range(9);
      data = $urandom;
      strb = $urandom;
      old_value = $urandom & regs[i].mask;
      wr(regs[i].addr, old_value);
      old_value = stored(regs[i].addr, old_value);
      rd_expect(regs[i].addr, old_value);
      wr(regs[i].addr, data, OKAY, strb);
      rd_expect(regs[i].addr, stored(regs[i].addr, merge(old_value, data, strb) & regs[i].mask));
    end

    for (int i = 5; i <= 13; i++) wr(regs[i].addr, regs[i].reset);

    // CTRL fields and the enables they drive
    wr(A_CTRL, 32'h0000000B, OKAY, 4'h0);
    rd_expect(A_CTRL, 0);
    wr(A_CTRL, 32'h00000009);
    check(!csr_lkp_enable, "lookups enabled old_value initialisation");
    init_done = 1;
    #1
    check(
        csr_lkp_enable && csr_init_skip_cnt && !csr_upd_enable, "enables after initialisation");
    init_busy = 1;
    #1 check(!csr_lkp_enable, "lookups enabled during initialisation");
    init_busy = 0;
    eng_busy  = 1;
    cnt_stale = 1;
    rd_expect(A_STATUS, 32'hE);
    init_busy = 1;
    rd_expect(A_STATUS, 32'hF);
    init_busy = 0;
    eng_busy  = 0;
    cnt_stale = 0;
    wr(A_CTRL, 32'h00000002);
    check(!csr_lkp_enable && csr_upd_enable && !csr_init_skip_cnt, "update enable alone");
    wr(A_CTRL, 0);

    // unmapped addresses
    for (int n = 0; n < 60; n++) begin
      logic [11:0] addr;
      bit mapped;
      addr = {$urandom_range(12'hFFF) >> 2, 2'b00};
      if (n < 8) addr = holes[n];
      mapped = (addr >= A_STAT_FIRST && addr <= 12'h190) || (addr == A_SEED_DATA0) || (addr == A_SEED_DATA1) ||
          (addr == A_SEED_DATA2);
      foreach (regs[i]) if (regs[i].addr == addr) mapped = 1;
      if (!mapped) begin
        wr(addr, 32'hFFFFFFFF, SLVERR);
        rd_expect(addr, 0, SLVERR);
      end
    end
    rd_expect(A_NH_V4, 0);
    rd_expect(A_ERR_IRQ_EN, 0);

    // seed window: reads of every row, then writes with the engines idle, a
    // row of every kind first (fixed and programmed bank bits)
    for (int r = 0; r < 72; r++) begin
      wr(A_SEED_ROW, r);
      rd_expect(A_SEED_DATA0, seed_model[r][31:0]);
      rd_expect(A_SEED_DATA1, seed_model[r][63:32]);
      rd_expect(A_SEED_DATA2, {9'd0, seed_model[r][86:64]});
    end
    for (int n = 0; n < 20; n++) begin
      int r;
      logic [86:0] row;
      r   = (n < $size(first_rows)) ? first_rows[n] : $urandom_range(71);
      row = {$urandom, $urandom, $urandom};
      wr(A_SEED_ROW, r);
      wr(A_SEED_DATA0, row[31:0]);
      wr(A_SEED_DATA1, row[63:32]);
      wr(A_SEED_DATA2, {9'd0, row[86:64]});
      seed_model[r] = jl_tb_fmt_pkg::seed_in_force(r, row);
      rd_expect(A_SEED_DATA0, seed_model[r][31:0]);
      rd_expect(A_SEED_DATA1, seed_model[r][63:32]);
      rd_expect(A_SEED_DATA2, {9'd0, seed_model[r][86:64]});
    end
    check_seed_vector("after commits");

    // commits refused while either engine is enabled or busy
    for (int n = 0; n < 4; n++) begin
      wr(A_SEED_ROW, 5);
      wr(A_SEED_DATA0, 32'hDEADBEEF);
      wr(A_SEED_DATA1, 32'hCAFEF00D);
      case (n)
        0: wr(A_CTRL, 1);
        1: wr(A_CTRL, 2);
        2: eng_busy = 1;
        default: init_busy = 1;
      endcase
      wr(A_SEED_DATA2, 32'h7FFFFF, SLVERR);
      rd_expect(A_SEED_DATA0, seed_model[5][31:0]);
      check_seed_vector("after a refused commit");
      wr(A_CTRL, 0);
      eng_busy  = 0;
      init_busy = 0;
    end

    // sticky errors, write one to clear, interrupt
    for (int cls = 0; cls < 6; cls++) begin
      recs[0] = random_rec(cls);
      recs[1] = 0;
      recs[2] = 0;
      recs[3] = 0;
      push_records(4'b0001 << (cls % 4), '{recs[0], recs[0], recs[0], recs[0]});
      log_model.push_back(recs[0]);
      repeat (3) @(negedge clk);
      rd_expect(A_ERR_STATUS, (32'd1 << (cls + 1)) - 1);
    end
    @(negedge clk);
    st_sat = 3'd2;
    @(negedge clk);
    st_sat = 0;
    repeat (3) @(negedge clk);
    rd_expect(A_ERR_STATUS, 32'hBF);
    check(!irq, "interrupt without enables");
    wr(A_ERR_IRQ_EN, 32'h80);
    repeat (2) @(negedge clk);
    check(irq, "interrupt for CNT_SAT");
    wr(A_ERR_STATUS, 32'h80, OKAY, 4'h0);
    rd_expect(A_ERR_STATUS, 32'hBF);
    wr(A_ERR_STATUS, 32'h81);
    rd_expect(A_ERR_STATUS, 32'h3E);
    repeat (2) @(negedge clk);
    check(!irq, "interrupt after clear");
    wr(A_ERR_IRQ_EN, 32'h02);
    repeat (2) @(negedge clk);
    check(irq, "interrupt for IDX_UNCORR");
    wr(A_ERR_STATUS, 32'hFF);
    rd_expect(A_ERR_STATUS, 0);
    repeat (2) @(negedge clk);
    check(!irq, "interrupt after clearing everything");
    wr(A_ERR_IRQ_EN, 0);

    // error log: records in arrival order, all sources of a cycle kept
    rd_expect(A_LOG_COUNT, log_model.size());
    for (int n = 0; n < 3; n++) begin
      logic [3:0] src;
      src = (n == 0) ? 4'hF : 4'($urandom_range(1, 15));
      for (int k = 0; k < 4; k++) recs[k] = random_rec($urandom_range(5));
      push_records(src, recs);
      for (int k = 0; k < 4; k++) if (src[k]) log_model.push_back(recs[k]);
    end
    repeat (2) @(negedge clk);
    rd_expect(A_LOG_COUNT, log_model.size());
    while (log_model.size() > 0) begin
      rd_expect(A_LOG_WORD0, log_model[0][31:0]);
      rd_expect(A_LOG_WORD0, log_model[0][31:0]);
      rd_expect(A_LOG_WORD1, log_model[0][63:32]);
      void'(log_model.pop_front());
      rd_expect(A_LOG_COUNT, log_model.size());
    end
    rd_expect(A_LOG_WORD0, 0);
    rd_expect(A_LOG_WORD1, 0);
    rd_expect(A_LOG_COUNT, 0);

    // overflow: only records beyond 16 are lost
    wr(A_ERR_STATUS, 32'hFF);
    for (int n = 0; n < 6; n++) begin
      for (int k = 0; k < 4; k++) recs[k] = random_rec($urandom_range(5));
      push_records(4'hF, recs);
      for (int k = 0; k < 4; k++) if (log_model.size() < 16) log_model.push_back(recs[k]);
    end
    repeat (2) @(negedge clk);
    rd_expect(A_LOG_COUNT, 16);
    rd_expect(A_LOG_OVERFLOW, 8);
    check(dut.csr_err_status_q[6], "LOG_OVERFLOW status bit");
    wr(A_LOG_OVERFLOW, 0, OKAY, 4'h0);
    rd_expect(A_LOG_OVERFLOW, 0);
    // one pop frees one place; a cycle with four records keeps one
    rd_expect(A_LOG_WORD1, log_model[0][63:32]);
    void'(log_model.pop_front());
    for (int k = 0; k < 4; k++) recs[k] = random_rec($urandom_range(5));
    push_records(4'hF, recs);
    log_model.push_back(recs[0]);
    repeat (2) @(negedge clk);
    rd_expect(A_LOG_COUNT, 16);
    rd_expect(A_LOG_OVERFLOW, 3);
    // the lost-record count stops at its maximum
    @(negedge clk);
    force dut.u_log.log_overflow_q = 32'hFFFFFFFE;
    @(negedge clk);
    release dut.u_log.log_overflow_q;
    for (int k = 0; k < 4; k++) recs[k] = random_rec($urandom_range(5));
    push_records(4'hF, recs);
    repeat (2) @(negedge clk);
    rd_expect(A_LOG_OVERFLOW, 32'hFFFFFFFF);
    rd_expect(A_LOG_COUNT, 16);
    while (log_model.size() > 0) begin
      rd_expect(A_LOG_WORD0, log_model[0][31:0]);
      rd_expect(A_LOG_WORD1, log_model[0][63:32]);
      void'(log_model.pop_front());
    end
    wr(A_LOG_OVERFLOW, 32'h1);
    wr(A_ERR_STATUS, 32'hFF);

    // statistics: random events, counters against the model, then clear
    wr(A_STAT_CTRL, 1);
    for (int i = 0; i < STATS; i++) stat_model[i] = 0;
    check_stats("after clear");
    for (int n = 0; n < 3000; n++) begin
      @(negedge clk);
      random_events(1'b1);
    end
    @(negedge clk);
    idle_events();
    repeat (4) @(negedge clk);
    check_stats("after random events");
    while (dut.csr_log_count != 0) begin
      rd_expect(A_LOG_WORD1, dut.csr_log_head[63:32]);
    end
    wr(A_STAT_CTRL, 0);
    rd_expect(A_STAT_FIRST, stat_model[0][31:0]);
    wr(A_STAT_CTRL, 1, OKAY, 4'hE);
    rd_expect(A_STAT_FIRST, stat_model[0][31:0]);
    wr(A_STAT_CTRL, 1);
    for (int i = 0; i < STATS; i++) stat_model[i] = 0;
    check_stats("after the second clear");

    // counters wrap at 32 bits
    force dut.u_stats.stats_count_q[6] = 32'hFFFFFF00;
    @(negedge clk);
    release dut.u_stats.stats_count_q[6];
    @(negedge clk);
    st_queries = 7'd127;
    @(negedge clk);
    st_queries = 7'd127;
    @(negedge clk);
    st_queries = 0;
    repeat (3) @(negedge clk);
    rd_expect(A_STAT_FIRST + 12'h18, 32'hFFFFFF00 + 254);
    @(negedge clk);
    st_queries = 7'd127;
    @(negedge clk);
    st_queries = 7'd127;
    @(negedge clk);
    st_queries = 0;
    repeat (3) @(negedge clk);
    rd_expect(A_STAT_FIRST + 12'h18, 32'd252);

    // Errors left out of the log in a cycle: each counts at its own kind and at
    // 0x18C, and sets its ERR_STATUS bit, beside the one record of its unit.
    wr(A_STAT_CTRL, 1);
    for (int i = 0; i < STATS; i++) stat_model[i] = 0;
    wr(A_ERR_STATUS, 32'hFF);
    recs[0] = random_rec(0);
    recs[1] = random_rec(4);
    recs[2] = random_rec(2);
    recs[3] = 0;
    @(negedge clk);
    err_valid[0] = 1'b1;
    err_rec[0] = recs[0];
    err_valid[1] = 1'b1;
    err_rec[1] = recs[1];
    err_valid[2] = 1'b1;
    err_rec[2] = recs[2];
    idx_drop_corr = 2'd1;
    idx_drop_uncorr = 2'd1;
    prb_drop_corr = 5'd12;
    prb_drop_uncorr = 5'd7;
    bf_drops = 6'd40;
    @(negedge clk);
    idle_events();
    repeat (4) @(negedge clk);
    stat_model[28] = 2;
    stat_model[29] = 1;
    stat_model[30] = 13;
    stat_model[31] = 7;
    stat_model[32] = 41;
    stat_model[35] = 61;
    check_stats("after a cycle with unlogged errors");
    rd_expect(A_ERR_STATUS, 32'h1F);
    while (dut.csr_log_count != 0) begin
      rd_expect(A_LOG_WORD1, dut.csr_log_head[63:32]);
    end

    // the largest counts of one cycle
    wr(A_ERR_STATUS, 32'hFF);
    @(negedge clk);
    err_valid[0] = 1'b1;
    err_rec[0] = random_rec(1);
    err_valid[2] = 1'b1;
    err_rec[2] = random_rec(3);
    idx_drop_uncorr = 2'd2;
    prb_drop_uncorr = 5'd19;
    bf_drops = 6'd63;
    @(negedge clk);
    idle_events();
    repeat (4) @(negedge clk);
    stat_model[29] += 3;
    stat_model[31] += 20;
    stat_model[32] += 63;
    stat_model[35] += 84;
    check_stats("after the largest counts of one cycle");
    rd_expect(A_ERR_STATUS, 32'h1A);
    while (dut.csr_log_count != 0) begin
      rd_expect(A_LOG_WORD1, dut.csr_log_head[63:32]);
    end
    wr(A_ERR_STATUS, 32'hFF);

    // read and write in flight together
    fork
      wr(A_NH_V6, 32'h000ABCDE);
      rd_expect(A_ID, 32'h4A4C504D);
    join
    rd_expect(A_NH_V6, 32'h000ABCDE);
    for (int order = 0; order < 3; order++) begin
      axil_write(A_NH_V4, 32'h100 + order, 4'hF, resp, order);
      check(resp === OKAY, "ordered write");
      rd_expect(A_NH_V4, 32'h100 + order);
    end

    // reset returns every register and the seed matrix to its reset value
    init_done = 0;
    apply_reset();
    foreach (regs[i]) rd_expect(regs[i].addr, regs[i].reset);
    check_seed_vector("second reset");

    if (errors == 0) begin
      $display("tb_csr: %0d checks", checks);
      $display("PASS");
    end else begin
      $fatal(1, "tb_csr: %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "timeout");
  end

endmodule
