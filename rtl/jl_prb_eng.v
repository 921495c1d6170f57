// Engine port of the hash table: single bucket reads and single way writes in
// the banks' idle cycles, or ahead of the probes after JL_HOLD_WAIT cycles of
// waiting, and the initialisation sweep that writes every entry empty. We
// register each request in a copy of its bank, with the write word already
// encoded, and grant and drive the RAMs from there. Read data is corrected in
// the cycle after the RAM read and answered one cycle later, as is a write.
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
    input  wire [             1:0] upd_prb_way,
    input  wire [            87:0] upd_prb_wdata,
    output wire                    prb_upd_done,
    output wire [           351:0] prb_upd_rdata,
    output wire [             3:0] prb_upd_rerr,

    // to the bank grants and RAM ports, one field per bank
    output wire                      eng_req,
    output wire                      eng_force,
    output wire [               7:0] eng_banks,
    input  wire                      eng_gnt,
    output wire [             767:0] wr_word,
    output wire [8*HT_BUCKET_AW-1:0] wr_bucket,
    output wire [              15:0] wr_way,
    output wire [               7:0] wr_write,
    output wire                      init_busy,
    output wire [  HT_BUCKET_AW-1:0] init_addr,
    input  wire [            3071:0] rd_data,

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
  localparam BUCKET_WORDS_W = JL_HT_WAYS * JL_HT_DATA_W;
  localparam BUCKET_RAW_W = JL_HT_WAYS * JL_HT_ENTRY_W;

  // request tracking
  reg              prb_pend_q;
  reg              prb_busy_q;
  reg              prb_after_q;
  reg [WAIT_W-1:0] prb_wait_q;
  reg              prb_init_q;
  reg [    AW-1:0] prb_init_addr_q;
  reg              prb_init_done_q;
  reg              prb_done_q;

  // A request is loaded when the port is idle, but not in the cycle after
  // done, where the level of the request just answered may still be up.
  wire prb_load = upd_prb_req && !prb_pend_q && !prb_busy_q && !prb_after_q;

  // write word with its check bits
  wire [JL_HT_CHECK_W-1:0] prb_wr_check;

  jl_secded_enc #(
      .K (JL_HT_DATA_W),
      .CW(JL_HT_CHECK_W)
  ) u_enc (
      .data (upd_prb_wdata),
      .check(prb_wr_check)
  );

  // Each bank has a copy of its own and only the copy of the request's bank
  // is loaded. The copies then differ, so synthesis keeps all eight, and each
  // drives the pins of its four RAMs alone.
  genvar bank_g;
  generate
    for (bank_g = 0; bank_g < JL_HT_BANKS; bank_g = bank_g + 1) begin : g_copy
      localparam [JL_HT_BANK_W-1:0] BANK = bank_g;

      reg [JL_HT_ENTRY_W-1:0] prb_copy_word_q;
      reg [           AW-1:0] prb_copy_bucket_q;
      reg [  JL_HT_WAY_W-1:0] prb_copy_way_q;
      reg                     prb_copy_write_q;

      always @(posedge clk) begin
        if (prb_load && (upd_prb_bank == BANK)) begin
          prb_copy_word_q   <= {prb_wr_check, upd_prb_wdata};
          prb_copy_bucket_q <= upd_prb_bucket;
          prb_copy_way_q    <= upd_prb_way;
          prb_copy_write_q  <= upd_prb_write;
        end
      end

      assign wr_word[bank_g*JL_HT_ENTRY_W+:JL_HT_ENTRY_W] = prb_copy_word_q;
      assign wr_bucket[bank_g*AW+:AW]                     = prb_copy_bucket_q;
      assign wr_way[bank_g*JL_HT_WAY_W+:JL_HT_WAY_W]      = prb_copy_way_q;
      assign wr_write[bank_g]                             = prb_copy_write_q;
    end
  endgenerate

  // shared copy for the read side and the report
  reg                    prb_write_q;
  reg [JL_HT_BANK_W-1:0] prb_bank_q;
  reg [  JL_HT_BANKS-1:0] prb_banks_q;
  reg [           AW-1:0] prb_bucket_q;
  integer                 bank_j;

  always @(posedge clk) begin
    if (prb_load) begin
      prb_write_q  <= upd_prb_write;
      prb_bank_q   <= upd_prb_bank;
      prb_bucket_q <= upd_prb_bucket;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_banks_q <= {JL_HT_BANKS{1'b0}};
    end else if (prb_load) begin
      for (bank_j = 0; bank_j < JL_HT_BANKS; bank_j = bank_j + 1) begin
        prb_banks_q[bank_j] <= (upd_prb_bank == bank_j[JL_HT_BANK_W-1:0]);
      end
    end
  end

  // grant request
  // Waiting is counted from the request level, not from the copy, so a
  // request raised in the cycle after done, which is loaded a cycle late,
  // still goes ahead of the probes JL_HOLD_WAIT cycles after it rose.
  assign eng_req   = prb_pend_q && !prb_init_q;
  assign eng_banks = prb_banks_q;
  assign eng_force = (prb_wait_q >= JL_HOLD_WAIT[WAIT_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_pend_q  <= 1'b0;
      prb_busy_q  <= 1'b0;
      prb_after_q <= 1'b0;
      prb_wait_q  <= {WAIT_W{1'b0}};
    end else begin
      prb_pend_q  <= prb_load || (prb_pend_q && !eng_gnt);
      prb_busy_q  <= (prb_busy_q && !prb_done_q) || eng_gnt;
      prb_after_q <= prb_done_q;
      if (!upd_prb_req || prb_busy_q || prb_init_q || eng_gnt) begin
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

  // access in flight
  reg prb_v_s1;
  reg prb_v_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_v_s1 <= 1'b0;
      prb_v_s2 <= 1'b0;
    end else begin
      prb_v_s1 <= eng_gnt;
      prb_v_s2 <= prb_v_s1;
    end
  end

  // bucket words of the bank
  reg     [BUCKET_RAW_W-1:0] prb_rd_words;
  integer                    bank_i;

  always @(*) begin
    prb_rd_words = {BUCKET_RAW_W{1'b0}};
    for (bank_i = 0; bank_i < JL_HT_BANKS; bank_i = bank_i + 1) begin
      if (prb_bank_q == bank_i[JL_HT_BANK_W-1:0]) begin
        prb_rd_words = rd_data[bank_i*BUCKET_RAW_W+:BUCKET_RAW_W];
      end
    end
  end

  // correction
  wire [BUCKET_WORDS_W-1:0] prb_fix_data;
  wire [    JL_HT_WAYS-1:0] prb_fix_corr;
  wire [    JL_HT_WAYS-1:0] prb_fix_uncorr;
  wire [  JL_HT_WAYS*8-1:0] prb_fix_syn;

  genvar way_g;
  generate
    for (way_g = 0; way_g < JL_HT_WAYS; way_g = way_g + 1) begin : g_fix
      jl_secded_dec #(
          .K (JL_HT_DATA_W),
          .CW(JL_HT_CHECK_W)
      ) u_dec (
          .data_in      (prb_rd_words[way_g*JL_HT_ENTRY_W+:JL_HT_DATA_W]),
          .check_in     (prb_rd_words[way_g*JL_HT_ENTRY_W+JL_HT_DATA_W+:JL_HT_CHECK_W]),
          .data_out     (prb_fix_data[way_g*JL_HT_DATA_W+:JL_HT_DATA_W]),
          .corrected    (prb_fix_corr[way_g]),
          .uncorrectable(prb_fix_uncorr[way_g]),
          .syndrome     (prb_fix_syn[way_g*8+:8])
      );
    end
  endgenerate

  reg [BUCKET_WORDS_W-1:0] prb_data_s2;
  reg [    JL_HT_WAYS-1:0] prb_corr_s2;
  reg [    JL_HT_WAYS-1:0] prb_uncorr_s2;
  reg [  JL_HT_WAYS*8-1:0] prb_syn_s2;

  always @(posedge clk) begin
    if (prb_v_s1) begin
      prb_data_s2   <= prb_fix_data;
      prb_corr_s2   <= prb_fix_corr;
      prb_uncorr_s2 <= prb_fix_uncorr;
      prb_syn_s2    <= prb_fix_syn;
    end
  end

  // answer and report
  // The answer is copied once more after the correction, so that its
  // register can be placed at the output port instead of at the decoders.
  reg [BUCKET_WORDS_W-1:0] prb_rdata_q;
  reg [    JL_HT_WAYS-1:0] prb_rerr_q;
  reg                      prb_ecc_v_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb_done_q  <= 1'b0;
      prb_ecc_v_q <= 1'b0;
    end else begin
      prb_done_q  <= prb_v_s2;
      prb_ecc_v_q <= prb_v_s2 && !prb_write_q;
    end
  end

  always @(posedge clk) begin
    if (prb_v_s2) begin
      prb_rdata_q <= prb_data_s2;
      prb_rerr_q  <= prb_uncorr_s2;
    end
  end

  // The request copy and the corrected words stay unchanged until the next
  // request, which comes after done, so the report reads them directly.
  assign prb_upd_done  = prb_done_q;
  assign prb_upd_rdata = prb_rdata_q;
  assign prb_upd_rerr  = prb_rerr_q;
  assign ecc_valid     = prb_ecc_v_q;
  assign ecc_corr      = prb_corr_s2;
  assign ecc_uncorr    = prb_uncorr_s2;
  assign ecc_syn       = prb_syn_s2;
  assign ecc_bank      = prb_bank_q;
  assign ecc_bucket    = prb_bucket_q;

endmodule
