// Formal harness for jl_prb at a small bucket count
module jl_prb_formal #(
    parameter HT_BUCKET_AW = 1
) (
    input logic clk,
    input logic rst_n,

    input logic        lkp_valid,
    input logic [ 6:0] lkp_slot,
    input logic        lkp_family,
    input logic [63:0] lkp_prefix,
    input logic [47:0] lkp_pos,
    input logic        lkp_short_valid,
    input logic [ 4:0] lkp_short_len,
    input logic [19:0] lkp_short_nh,

    input logic                    eng_init_req,
    input logic                    eng_req,
    input logic                    eng_write,
    input logic [             2:0] eng_bank,
    input logic [HT_BUCKET_AW-1:0] eng_bucket,
    input logic [             1:0] eng_way,
    input logic [            87:0] eng_wdata
);

  `include "jl_defs.vh"
  `include "jl_seed_default.vh"

  localparam int AW = HT_BUCKET_AW;
  localparam int SLOTS = 128;

  logic         res0_valid;
  logic [  6:0] res0_slot;
  logic         res1_valid;
  logic [  6:0] res1_slot;
  logic         init_done;
  logic         eng_done;

  // The reorder head stays at slot 0 and lookups arrive in increasing slot
  // order, which no bounded run can wrap. The seed is the reset value,
  // because a symbolic seed makes every hash bit a product of two unknowns.
  jl_prb #(
      .HT_BUCKET_AW(AW)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_seed           (JL_SEED_DEFAULT),
      .bf_prb_valid       (lkp_valid),
      .bf_prb_slot        (lkp_slot),
      .bf_prb_family      (lkp_family),
      .bf_prb_prefix      (lkp_prefix),
      .bf_prb_pos         (lkp_pos),
      .bf_prb_short_valid (lkp_short_valid),
      .bf_prb_short_len   (lkp_short_len),
      .bf_prb_short_nh    (lkp_short_nh),
      .rob_prb_head       (7'd0),
      .prb_rob0_valid     (res0_valid),
      .prb_rob0_slot      (res0_slot),
      .prb_rob0_kind      (),
      .prb_rob0_nh        (),
      .prb_rob0_len       (),
      .prb_rob1_valid     (res1_valid),
      .prb_rob1_slot      (res1_slot),
      .prb_rob1_kind      (),
      .prb_rob1_nh        (),
      .prb_rob1_len       (),
      .prb_req_pcredit_ret(),
      .upd_prb_init_req   (eng_init_req),
      .prb_upd_init_done  (init_done),
      .upd_prb_req        (eng_req),
      .upd_prb_write      (eng_write),
      .upd_prb_bank       (eng_bank),
      .upd_prb_bucket     (eng_bucket),
      .upd_prb_way        (eng_way),
      .upd_prb_wdata      (eng_wdata),
      .prb_upd_done       (eng_done),
      .prb_upd_rdata      (),
      .prb_upd_rerr       (),
      .prb_err_valid      (),
      .prb_err_rec        (),
      .prb_err_drop       (),
      .prb_stat_probes    (),
      .prb_stat_misses    ()
  );

  // reset in the first cycle
  logic started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // slots holding a lookup
  logic [SLOTS-1:0] busy_q;
  logic [      7:0] next_slot_q;
  logic             eng_req_q;
  logic             eng_init_q;
  logic [     95:0] eng_fields_q;

  wire  [     95:0] eng_fields = {eng_write, eng_bank, eng_bucket, eng_way, eng_wdata};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= '0;
      next_slot_q <= '0;
      eng_req_q   <= 1'b0;
      eng_init_q  <= 1'b0;
    end else begin
      if (lkp_valid) begin
        busy_q[lkp_slot] <= 1'b1;
        next_slot_q      <= 8'(lkp_slot) + 8'd1;
      end
      if (res0_valid) busy_q[res0_slot] <= 1'b0;
      if (res1_valid) busy_q[res1_slot] <= 1'b0;
      eng_req_q  <= eng_req && !eng_done;
      eng_init_q <= eng_init_req && !init_done;
    end
  end

  always @(posedge clk) begin
    eng_fields_q <= eng_fields;
  end

  // Input contract. A lookup takes a free slot with at least one positive
  // length, and engine requests hold their fields until
  // done. The engine never asks for a bucket access during initialisation.
  always @(*) begin
    if (!rst_n) assume (!lkp_valid && !eng_req && !eng_init_req);
    if (lkp_valid) begin
      assume (8'(lkp_slot) >= next_slot_q && !busy_q[lkp_slot] && lkp_pos != '0);
      assume (lkp_family || lkp_pos[47:16] == '0);
    end
    if (eng_req_q) assume (eng_req && eng_fields == eng_fields_q);
    if (eng_init_q) assume (eng_init_req);
    assume (!(eng_req && eng_init_req));
  end

  // a probe reads all four ways of both of its buckets
  function automatic bit reads_buckets(logic [31:0] en, logic [31:0] we, logic [32*AW-1:0] addr,
                                       logic [7:0] banks, logic [7:0] banks_a,
                                       logic [AW-1:0] bucket_a, logic [AW-1:0] bucket_b);
    bit ok = 1'b1;
    for (int b = 0; b < 8; b++) begin
      for (int w = 0; w < 4; w++) begin
        if (banks[b]) begin
          ok &= en[b*4+w] && !we[b*4+w] && (addr[(b*4+w)*AW+:AW] == (banks_a[b] ? bucket_a : bucket_b));
        end
      end
    end
    return ok;
  endfunction

  function automatic bit two_banks(logic [7:0] banks, logic [7:0] banks_a);
    return $countones(banks) == 2 && $countones(banks_a) == 1 && (banks_a & ~banks) == '0;
  endfunction

  wire       issue0 = dut.prb_l0_req && dut.prb_l0_gnt;
  wire       issue1 = dut.prb_l1_req && dut.prb_l1_gnt;
  wire [7:0] bank_l0 = dut.prb_bank_l0;
  wire [7:0] bank_l1 = dut.prb_bank_l1;
  wire [7:0] bank_eng = dut.prb_bank_eng;
  wire       init_busy = dut.prb_init_busy;

  // properties
  always @(*) begin
    if (rst_n && started_q) begin
      a_result0_once : assert (!res0_valid || (busy_q[res0_slot] && !res0_slot[0]));
      a_result1_once : assert (!res1_valid || (busy_q[res1_slot] && res1_slot[0]));
      a_issue0_busy : assert (!issue0 || (busy_q[dut.prb_l0_slot] && !dut.prb_l0_slot[0]));
      a_issue1_busy : assert (!issue1 || (busy_q[dut.prb_l1_slot] && dut.prb_l1_slot[0]));
      a_lane0_banks : assert (bank_l0 == (issue0 ? dut.prb_l0_banks : 8'd0)
          && (!dut.prb_l0_req || two_banks(dut.prb_l0_banks, dut.prb_l0_banks_a)));
      a_lane1_banks : assert (bank_l1 == (issue1 ? dut.prb_l1_banks : 8'd0)
          && (!dut.prb_l1_req || two_banks(dut.prb_l1_banks, dut.prb_l1_banks_a)));
      a_lane0_read : assert (!issue0 || reads_buckets(dut.prb_ram_en, dut.prb_ram_we, dut.prb_ram_addr,
          dut.prb_l0_banks, dut.prb_l0_banks_a, dut.prb_l0_bucket_a, dut.prb_l0_bucket_b));
      a_lane1_read : assert (!issue1 || reads_buckets(dut.prb_ram_en, dut.prb_ram_we, dut.prb_ram_addr,
          dut.prb_l1_banks, dut.prb_l1_banks_a, dut.prb_l1_bucket_a, dut.prb_l1_bucket_b));
      a_bank_once : assert ((bank_l0 & bank_l1) == '0 && (bank_l0 & bank_eng) == '0
          && (bank_l1 & bank_eng) == '0);
      a_init_alone : assert (!init_busy || (!issue0 && !issue1 && !dut.prb_eng_gnt));
      a_done_req : assert (!eng_done || eng_req);
    end
  end

  // reachability
  always @(*) begin
    if (rst_n && started_q) begin
      c_result0 : cover (res0_valid);
      c_result1 : cover (res1_valid);
      c_both_issue : cover (issue0 && issue1);
      c_result_while_busy : cover (res0_valid && $countones(busy_q) == 2);
      c_engine_read : cover (eng_done && !eng_write && busy_q != '0);
    end
  end

endmodule
