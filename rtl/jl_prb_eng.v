// Engine port of the hash table: single bucket reads and single way writes in
// the banks' idle cycles, or ahead of the probes after JL_HOLD_WAIT cycles of
// waiting, and the initialisation sweep that writes every entry empty. Read
// data is corrected and answered two cycles after the RAM read, and a write is
// answered on the same schedule.
module jl_prb_eng #(
    parameter HT_BUCKET_AW = 14
) (
    input wire clk,
    input wire rst_n,

    input  wire                    upd_prb_init_req,
    output wire                    prb_upd_init_done,
    input  wire                    upd_prb_req,
    input  wire                    upd_prb_write,
    input  wire [             2:0] upd_prb_bank,
    input  wire [HT_BUCKET_AW-1:0] upd_prb_bucket,
    input  wire [            87:0] upd_prb_wdata,
    output wire                    prb_upd_done,
    output wire [           351:0] prb_upd_rdata,
    output wire [             3:0] prb_upd_rerr,

    // to the bank grants and RAM ports
    output wire                    eng_req,
    output wire                    eng_force,
    output wire [             7:0] eng_banks,
    input  wire                    eng_gnt,
    output wire [            95:0] wr_word,
    output wire                    init_busy,
    output wire [HT_BUCKET_AW-1:0] init_addr,
    input  wire [          3071:0] rd_data,

    // correction report of engine reads
    output wire                    ecc_valid,
    output wire [             3:0] ecc_corr,
    output wire [             3:0] ecc_uncorr,
    output wire [            31:0] ecc_syn,
    output wire [             2:0] ecc_bank,
    output wire [HT_BUCKET_AW-1:0] ecc_bucket
);

  // shared constants, most unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "jl_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = HT_BUCKET_AW;
  localparam WAIT_W = 5;
  localparam BUCKET_WORDS_W = JL_HT_WAYS * JL_HT_ENTRY_W;

  // request tracking
  reg                       prb_busy_q;
  reg     [     WAIT_W-1:0] prb_wait_q;
  reg                       prb_init_q;
  reg     [         AW-1:0] prb_init_addr_q;
  reg                       prb_init_done_q;
  reg                       prb_done_q;

  // A request is served from its second cycle on, with its bank decoded in
  // the first, so no input reaches the grants combinationally.
  reg                       prb_seen_q;
  reg     [JL_HT_BANKS-1:0] prb_banks_q;
  integer                   bank_j;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_seen_q  <= 1'b0;
      prb_banks_q <= {JL_HT_BANKS{1'b0}};
    end else begin
      prb_seen_q <= upd_prb_req && !prb_busy_q;
      for (bank_j = 0; bank_j < JL_HT_BANKS; bank_j = bank_j + 1) begin
        prb_banks_q[bank_j] <= (upd_prb_bank == bank_j[JL_HT_BANK_W-1:0]);
      end
    end
  end

  // The first cycle counts as waiting, so the request goes ahead of the probes
  // once it has waited JL_HOLD_WAIT cycles in all.
  assign eng_req   = prb_seen_q && upd_prb_req && !prb_busy_q && !prb_init_q;
  assign eng_banks = prb_banks_q;
  assign eng_force = (prb_wait_q >= JL_HOLD_WAIT[WAIT_W-1:0] - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_busy_q <= 1'b0;
      prb_wait_q <= {WAIT_W{1'b0}};
    end else begin
      prb_busy_q <= (prb_busy_q && !prb_done_q) || eng_gnt;
      if (!eng_req || eng_gnt) begin
        prb_wait_q <= {WAIT_W{1'b0}};
      end else if (!eng_force) begin
        prb_wait_q <= prb_wait_q + 1'b1;
      end
    end
  end

  // initialisation sweep, one bucket of every way RAM per cycle
  wire prb_init_start = upd_prb_init_req && !prb_init_q && !prb_init_done_q;
  wire prb_init_last = prb_init_q && (prb_init_addr_q == {AW{1'b1}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_init_q      <= 1'b0;
      prb_init_addr_q <= {AW{1'b0}};
      prb_init_done_q <= 1'b0;
    end else begin
      prb_init_done_q <= prb_init_last;
      if (prb_init_start) begin
        prb_init_q      <= 1'b1;
        prb_init_addr_q <= {AW{1'b0}};
      end else if (prb_init_q) begin
        prb_init_q      <= !prb_init_last;
        prb_init_addr_q <= prb_init_addr_q + 1'b1;
      end
    end
  end

  assign init_busy         = prb_init_q;
  assign init_addr         = prb_init_addr_q;
  assign prb_upd_init_done = prb_init_done_q;

  // write word with its check bits
  wire [JL_HT_CHECK_W-1:0] prb_wr_check;

  jl_secded_enc #(
      .K (JL_HT_DATA_W),
      .CW(JL_HT_CHECK_W)
  ) u_enc (
      .data (upd_prb_wdata),
      .check(prb_wr_check)
  );

  assign wr_word = {prb_wr_check, upd_prb_wdata};

  // access in flight
  reg                    prb_v_s1;
  reg                    prb_write_s1;
  reg [JL_HT_BANK_W-1:0] prb_bank_s1;
  reg [          AW-1:0] prb_bucket_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_v_s1 <= 1'b0;
    end else begin
      prb_v_s1 <= eng_gnt;
    end
  end

  always @(posedge clk) begin
    if (eng_gnt) begin
      prb_write_s1  <= upd_prb_write;
      prb_bank_s1   <= upd_prb_bank;
      prb_bucket_s1 <= upd_prb_bucket;
    end
  end

  // bucket words of the bank
  reg     [BUCKET_WORDS_W-1:0] prb_rd_words;
  integer                      bank_i;

  always @(*) begin
    prb_rd_words = {BUCKET_WORDS_W{1'b0}};
    for (bank_i = 0; bank_i < JL_HT_BANKS; bank_i = bank_i + 1) begin
      if (prb_bank_s1 == bank_i[JL_HT_BANK_W-1:0]) begin
        prb_rd_words = rd_data[bank_i*BUCKET_WORDS_W+:BUCKET_WORDS_W];
      end
    end
  end

  reg                      prb_v_s2;
  reg                      prb_write_s2;
  reg [  JL_HT_BANK_W-1:0] prb_bank_s2;
  reg [            AW-1:0] prb_bucket_s2;
  reg [BUCKET_WORDS_W-1:0] prb_raw_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_v_s2 <= 1'b0;
    end else begin
      prb_v_s2 <= prb_v_s1;
    end
  end

  always @(posedge clk) begin
    if (prb_v_s1) begin
      prb_write_s2  <= prb_write_s1;
      prb_bank_s2   <= prb_bank_s1;
      prb_bucket_s2 <= prb_bucket_s1;
      prb_raw_s2    <= prb_rd_words;
    end
  end

  // correction
  wire [JL_HT_WAYS*JL_HT_DATA_W-1:0] prb_fix_data;
  wire [             JL_HT_WAYS-1:0] prb_fix_corr;
  wire [             JL_HT_WAYS-1:0] prb_fix_uncorr;
  wire [           JL_HT_WAYS*8-1:0] prb_fix_syn;

  genvar way_g;
  generate
    for (way_g = 0; way_g < JL_HT_WAYS; way_g = way_g + 1) begin : g_fix
      jl_secded_dec #(
          .K (JL_HT_DATA_W),
          .CW(JL_HT_CHECK_W)
      ) u_dec (
          .data_in      (prb_raw_s2[way_g*JL_HT_ENTRY_W+:JL_HT_DATA_W]),
          .check_in     (prb_raw_s2[way_g*JL_HT_ENTRY_W+JL_HT_DATA_W+:JL_HT_CHECK_W]),
          .data_out     (prb_fix_data[way_g*JL_HT_DATA_W+:JL_HT_DATA_W]),
          .corrected    (prb_fix_corr[way_g]),
          .uncorrectable(prb_fix_uncorr[way_g]),
          .syndrome     (prb_fix_syn[way_g*8+:8])
      );
    end
  endgenerate

  // answer and report
  reg [JL_HT_WAYS*JL_HT_DATA_W-1:0] prb_rdata_q;
  reg [             JL_HT_WAYS-1:0] prb_rerr_q;
  reg                               prb_ecc_v_q;
  reg [             JL_HT_WAYS-1:0] prb_ecc_corr_q;
  reg [             JL_HT_WAYS-1:0] prb_ecc_uncorr_q;
  reg [           JL_HT_WAYS*8-1:0] prb_ecc_syn_q;
  reg [           JL_HT_BANK_W-1:0] prb_ecc_bank_q;
  reg [                     AW-1:0] prb_ecc_bucket_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_done_q  <= 1'b0;
      prb_ecc_v_q <= 1'b0;
    end else begin
      prb_done_q  <= prb_v_s2;
      prb_ecc_v_q <= prb_v_s2 && !prb_write_s2;
    end
  end

  always @(posedge clk) begin
    if (prb_v_s2) begin
      prb_rdata_q      <= prb_fix_data;
      prb_rerr_q       <= prb_fix_uncorr;
      prb_ecc_corr_q   <= prb_fix_corr;
      prb_ecc_uncorr_q <= prb_fix_uncorr;
      prb_ecc_syn_q    <= prb_fix_syn;
      prb_ecc_bank_q   <= prb_bank_s2;
      prb_ecc_bucket_q <= prb_bucket_s2;
    end
  end

  assign prb_upd_done  = prb_done_q;
  assign prb_upd_rdata = prb_rdata_q;
  assign prb_upd_rerr  = prb_rerr_q;
  assign ecc_valid     = prb_ecc_v_q;
  assign ecc_corr      = prb_ecc_corr_q;
  assign ecc_uncorr    = prb_ecc_uncorr_q;
  assign ecc_syn       = prb_ecc_syn_q;
  assign ecc_bank      = prb_ecc_bank_q;
  assign ecc_bucket    = prb_ecc_bucket_q;

endmodule
