// Assertions of the filter stage front end: pack register, lanes and issue

// Pack register: query placement, tags, record and credit surpluses
module jl_bf_pack_chk #(
    parameter RA_AW = 6,
    parameter POS_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire               pk_valid_q,
    input wire [       63:0] pk_query_valid_q,
    input wire [(64*62)-1:0] pk_query_q,
    input wire [  POS_W-1:0] pk_wpos_q,
    input wire [  RA_AW-1:0] pk_entry_q,
    input wire [        2:0] pk_span_q,
    input wire [        5:0] pk_total_q,
    input wire               pk_follow_q,
    input wire [       47:0] pk_queried_q,
    input wire [       98:0] pk_ctx_q,
    input wire [        6:0] pk_pcredit_q,
    input wire [        5:0] pk_qcredit_q,
    input wire [        2:0] pk_ecredit_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam ENTRIES = 1 << RA_AW;

  // the w of the lookup in the pack register, the entry after the last
  // lookup and the queried lengths of the lookup before
  logic [POS_W-1:0] w_q;
  logic [RA_AW-1:0] next_entry_q;
  logic [47:0] prev_queried_q;
  logic prev_seen_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_q <= '0;
      next_entry_q <= '0;
      prev_queried_q <= '0;
      prev_seen_q <= 1'b0;
    end else begin
      w_q <= pk_wpos_q;
      if (pk_valid_q) begin
        next_entry_q <= pk_entry_q + RA_AW'(pk_span_q);
        prev_queried_q <= pk_queried_q;
        prev_seen_q <= 1'b1;
      end
    end
  end

  wire family = pk_ctx_q[7];
  wire uncorrectable = pk_ctx_q[98];
  wire [5:0] reserve = family ? 6'd48 : 6'd16;
  wire [2:0] entries = family ? 3'd6 : 3'd2;
  wire [POS_W-1:0] wpos_next;
  wire [5:0] issued = pk_follow_q ? 6'd0 : pk_total_q;
  wire [2:0] span = (pk_follow_q || pk_total_q == 6'd0) ? 3'd1 :
      pk_total_q[5:3] + {2'b00, pk_total_q[2:0] != 3'd0};

  assign wpos_next = w_q + POS_W'(issued);

  // every valid query's tag from its lane's rank, (lane - w) mod 32 plus 32 for a second query
  logic tags_ok;
  logic second_ok;
  always_comb begin
    tags_ok   = 1'b1;
    second_ok = 1'b1;
    for (int j = 0; j < 64; j++) begin
      if (pk_query_valid_q[j]) begin
        automatic int rank = ((j % 32) - int'(w_q[4:0]) + 32) % 32 + (j >= 32 ? 32 : 0);
        automatic logic [8:0] tag = pk_query_q[j*62+53+:9];
        automatic int entry = (int'(pk_entry_q) + rank / 8) % ENTRIES;
        automatic int offset = (int'(tag[8:3]) - int'(pk_entry_q) + ENTRIES) % ENTRIES;
        if (rank >= int'(pk_total_q) || offset >= int'(pk_span_q) || int'(tag[8:3]) != entry ||
            int'(tag[2:0]) != rank % 8)
          tags_ok = 1'b0;
      end
    end
    for (int j = 0; j < 32; j++)
    if (pk_query_valid_q[32+j] && !pk_query_valid_q[j]) second_ok = 1'b0;
  end

  a_query_owner :
  assert property (pk_query_valid_q != '0 |-> pk_valid_q && !pk_follow_q)
  else $error("query packed without a lookup that issues");

  a_query_count :
  assert property (pk_valid_q && !pk_follow_q |-> $countones(pk_query_valid_q) == pk_total_q)
  else
    $error("%0d queries packed for %0d queried lengths", $countones(pk_query_valid_q), pk_total_q);

  a_second_query :
  assert property (second_ok)
  else $error("second query of a lane without a first");

  a_query_tags :
  assert property (tags_ok)
  else $error("packed query tag outside its lookup's entries or not at its rank");

  a_total :
  assert property (pk_valid_q |-> pk_total_q == $countones(pk_queried_q))
  else $error("query total %0d for %0d queried lengths", pk_total_q, $countones(pk_queried_q));

  a_queried_family :
  assert property (pk_valid_q && !family |-> pk_queried_q[47:16] == '0)
  else $error("IPv6 length queried for an IPv4 lookup");

  a_queried_uncorrectable :
  assert property (pk_valid_q && uncorrectable |-> pk_queried_q == '0 && !pk_follow_q)
  else $error("lengths queried for an uncorrectable index entry");

  a_follow_rule :
  assert property (pk_valid_q && pk_follow_q |->
      prev_seen_q && pk_queried_q != '0 && pk_queried_q == prev_queried_q)
  else $error("follower with other lengths than the lookup before");

  a_span :
  assert property (pk_valid_q |-> pk_span_q == span)
  else $error("span %0d for %0d queries", pk_span_q, pk_total_q);

  a_wpos :
  assert property (pk_valid_q |-> pk_wpos_q == wpos_next)
  else $error("write position did not advance by the queries issued");

  a_wpos_hold :
  assert property (!pk_valid_q |-> pk_wpos_q == w_q)
  else $error("write position moved without a lookup");

  a_entry :
  assert property (pk_valid_q |-> pk_entry_q == next_entry_q)
  else $error("lookup given entry %0d, expected %0d", pk_entry_q, next_entry_q);

  a_credits :
  assert property (pk_valid_q |->
      pk_pcredit_q == 7'(reserve - pk_total_q) && pk_qcredit_q == reserve - issued &&
      pk_ecredit_q == entries - pk_span_q)
  else $error("credit surpluses %0d/%0d/%0d wrong", pk_pcredit_q, pk_qcredit_q, pk_ecredit_q);

  a_credits_idle :
  assert property (!pk_valid_q |-> pk_pcredit_q == '0 && pk_qcredit_q == '0 && pk_ecredit_q == '0)
  else $error("credits returned with no lookup");

  c_follower :
  cover property (pk_valid_q && pk_follow_q);

  c_second_queries :
  cover property ($countones(pk_query_valid_q[63:32]) == 16);

endmodule

// Lanes: occupancy, pops, the oldest position and query credits
module jl_bf_lanes_chk #(
    parameter ROWS  = 10,
    parameter POS_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire              in_load,
    input wire [      63:0] in_valid,
    input wire [ POS_W-1:0] in_wpos,
    input wire [      31:0] head_valid,
    input wire [      31:0] head_pop,
    input wire [ POS_W-1:0] oldest_pos_q,
    input wire [       8:0] qcredit_ret_q,
    input wire [(32*4)-1:0] lane_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic count_ok;
  logic room_ok;
  logic pair_ok;
  logic head_ok;
  logic empty;
  always_comb begin
    count_ok = 1'b1;
    room_ok = 1'b1;
    pair_ok = 1'b1;
    head_ok = 1'b1;
    empty = !in_load || in_valid == '0;
    for (int l = 0; l < 32; l++) begin
      automatic int n = int'(lane_count[l*4+:4]);
      if (n > ROWS) count_ok = 1'b0;
      if (in_load && n + int'(in_valid[l]) + int'(in_valid[32+l]) > ROWS) room_ok = 1'b0;
      if (in_valid[32+l] && !in_valid[l]) pair_ok = 1'b0;
      if (head_valid[l] != (n != 0 || in_valid[l])) head_ok = 1'b0;
      if (n != 0) empty = 1'b0;
    end
  end

  a_lane_bound :
  assert property (count_ok)
  else $error("lane over its %0d rows", ROWS);

  a_lane_room :
  assert property (room_ok)
  else $error("queries packed into a lane without room");

  a_lane_pair :
  assert property (pair_ok)
  else $error("lane given a second query without a first");

  a_head_valid :
  assert property (head_ok)
  else $error("lane head valid differs from its count and the pack register");

  // the lanes take the query valid bits without the load flag
  a_load_valid :
  assert property (in_valid != '0 |-> in_load)
  else $error("query valid bits without a lookup in the pack register");

  a_pop_valid :
  assert property ((head_pop & ~head_valid) == '0)
  else $error("pop of a lane with no head: %h", head_pop & ~head_valid);

  wire [POS_W-1:0] lag = in_wpos - oldest_pos_q;

  // The oldest position lags the write position by at most the query credits.
  a_oldest_behind :
  assert property (lag <= 32 * ROWS)
  else $error("oldest position %0d passed the write position %0d", oldest_pos_q, in_wpos);

  // Credits come back only for queries that have issued, and all of them
  // once the lanes have been empty for two cycles.
  longint popped;
  longint returned;
  int idle;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped <= 0;
      returned <= 0;
      idle <= 0;
    end else begin
      popped <= popped + $countones(head_pop);
      returned <= returned + qcredit_ret_q;
      idle <= empty ? (idle < 3 ? idle + 1 : idle) : 0;
    end
  end

  a_credit_issued :
  assert property (returned <= popped)
  else $error("%0d query credits returned for %0d queries issued", returned, popped);

  a_credit_all :
  assert property (idle >= 3 |-> returned == popped)
  else $error("lanes empty with %0d query credits not returned", popped - returned);

  c_lane_deep :
  cover property (lane_count[3:0] >= 4'(ROWS / 2));

endmodule

// Issue: pops, ports, bank room and the oldest head
module jl_bf_issue_chk #(
    parameter QDEPTH = 6
) (
    input wire clk,
    input wire rst_n,

    input wire [       31:0] head_valid,
    input wire [(32*62)-1:0] head_query,
    input wire [        4:0] oldest_lane,
    input wire [       31:0] head_pop,
    input wire [       31:0] bank_freed,
    input wire [       63:0] stg_valid_q,
    input wire [ (32*3)-1:0] space
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // issues per bank this cycle
  int unsigned issued[32];
  always_comb begin
    for (int b = 0; b < 32; b++) issued[b] = 0;
    for (int l = 0; l < 32; l++) if (head_pop[l]) issued[head_query[l*62+:5]]++;
  end

  logic two_ok;
  logic room_ok;
  logic space_ok;
  logic port_ok;
  logic freed_ok;
  always_comb begin
    two_ok   = 1'b1;
    room_ok  = 1'b1;
    space_ok = 1'b1;
    port_ok  = 1'b1;
    freed_ok = 1'b1;
    for (int b = 0; b < 32; b++) begin
      if (issued[b] > 2) two_ok = 1'b0;
      if (issued[b] > space[b*3+:3]) room_ok = 1'b0;
      if (space[b*3+:3] > QDEPTH) space_ok = 1'b0;
      if (stg_valid_q[2*b+1] && !stg_valid_q[2*b]) port_ok = 1'b0;
      if (bank_freed[b] && space[b*3+:3] >= QDEPTH) freed_ok = 1'b0;
    end
  end

  // staged queries and room count per bank, from the issues and freed entries a cycle before
  int unsigned issued_q[32];
  int unsigned space_next_q[32];
  always @(posedge clk) begin
    for (int b = 0; b < 32; b++) begin
      issued_q[b] <= issued[b];
      space_next_q[b] <= space[b*3+:3] - issued[b] + int'(bank_freed[b]);
    end
  end

  logic [31:0] staged_ok;
  logic [31:0] step_ok;
  always_comb begin
    for (int b = 0; b < 32; b++) begin
      staged_ok[b] = (int'(stg_valid_q[2*b]) + int'(stg_valid_q[2*b+1]) == issued_q[b]);
      step_ok[b]   = (int'(space[b*3+:3]) == space_next_q[b]);
    end
  end

  a_pop_valid :
  assert property ((head_pop & ~head_valid) == '0)
  else $error("issue from a lane with no head");

  a_bank_two :
  assert property (two_ok)
  else $error("more than two queries issued to one bank");

  a_bank_room :
  assert property (room_ok)
  else $error("query issued to a bank without room");

  a_space_range :
  assert property (space_ok)
  else $error("bank room count over %0d", QDEPTH);

  a_freed_room :
  assert property (freed_ok)
  else $error("entry freed in a bank whose room count is full");

  a_port_order :
  assert property (port_ok)
  else $error("bank port 1 staged without port 0");

  a_staged :
  assert property ($past(rst_n) |-> staged_ok == '1)
  else $error("staged queries differ from the issues of the cycle before: %h", ~staged_ok);

  a_space_step :
  assert property ($past(rst_n) |-> step_ok == '1)
  else $error("bank room count did not follow the issues and freed entries");

  // The head of the oldest lane ranks first at its bank, so it issues when its bank has room.
  a_oldest_first :
  assert property (head_valid[oldest_lane] && space[head_query[oldest_lane*62+:5]*3+:3] != 3'd0
                   |-> head_pop[oldest_lane])
  else $error("head of the oldest lane %0d held back with room in its bank", oldest_lane);

  c_two_ports :
  cover property (stg_valid_q[1]);

  c_bank_full :
  cover property (space[2:0] == 3'd0 && head_valid != '0);
endmodule

bind jl_bf_pack jl_bf_pack_chk #(
    .RA_AW(RA_AW),
    .POS_W(POS_W)
) u_pack_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pk_valid_q      (pk_valid_q),
    .pk_query_valid_q(pk_query_valid_q),
    .pk_query_q      (pk_query_q),
    .pk_wpos_q       (pk_wpos_q),
    .pk_entry_q      (pk_entry_q),
    .pk_span_q       (pk_span_q),
    .pk_total_q      (pk_total_q),
    .pk_follow_q     (pk_follow_q),
    .pk_queried_q    (pk_queried_q),
    .pk_ctx_q        (pk_ctx_q),
    .pk_pcredit_q    (pk_pcredit_q),
    .pk_qcredit_q    (pk_qcredit_q),
    .pk_ecredit_q    (pk_ecredit_q)
);

bind jl_bf_lanes jl_bf_lanes_chk #(
    .ROWS (ROWS),
    .POS_W(POS_W)
) u_lanes_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_load      (in_load),
    .in_valid     (in_valid),
    .in_wpos      (in_wpos),
    .head_valid   (head_valid),
    .head_pop     (head_pop),
    .oldest_pos_q ({ln_oldest_high_q, oldest_lane_q}),
    .qcredit_ret_q(qcredit_ret_q),
    .lane_count   (lane_count)
);

bind jl_bf_issue jl_bf_issue_chk #(
    .QDEPTH(QDEPTH)
) u_issue_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .head_valid (head_valid),
    .head_query (head_query),
    .oldest_lane(oldest_lane),
    .head_pop   (head_pop),
    .bank_freed (bank_freed),
    .stg_valid_q(stg_valid_q),
    .space      (space)
);
