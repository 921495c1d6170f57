// Assertions of the filter stage front end: pack register, lanes and issue

// Pack register and the queries formed from it: placement, tags, record
// and credit surpluses
module jl_bf_pack_chk #(
    parameter RA_AW = 6,
    parameter POS_W = 10
) (
    input wire clk,
    input wire rst_n,

    input wire               in_valid,
    input wire               pk_valid_q,
    input wire [       63:0] pk_query_valid_q,
    input wire [(64*63)-1:0] pk_query,
    input wire [  POS_W-1:0] pk_wpos_q,
    input wire [  RA_AW-1:0] pk_entry_q,
    input wire [        2:0] pk_span_q,
    input wire [        5:0] pk_total_q,
    input wire               pk_follow_q,
    input wire [       47:0] pk_queried_q,
    input wire [       98:0] pk_ctx_q,
    input wire [       35:0] pk_group_above_q,
    input wire [        6:0] pk_pcredit_q,
    input wire [        5:0] pk_qcredit,
    input wire [        1:0] pk_ecredit
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam ENTRIES = 1 << RA_AW;

  // the w of the lookup in the pack register, the entry after the last
  // lookup, the queried lengths of the lookup before and the surpluses
  // given in the arrival cycle of the lookup in the pack register
  logic [POS_W-1:0] w_q;
  logic [RA_AW-1:0] next_entry_q;
  logic [47:0] prev_queried_q;
  logic prev_seen_q;
  logic [5:0] qcredit_q;
  logic [1:0] ecredit_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_q <= '0;
      next_entry_q <= '0;
      prev_queried_q <= '0;
      prev_seen_q <= 1'b0;
      qcredit_q <= '0;
      ecredit_q <= '0;
    end else begin
      w_q <= pk_wpos_q;
      qcredit_q <= pk_qcredit;
      ecredit_q <= pk_ecredit;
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
  wire [1:0] entries = family ? 2'd3 : 2'd1;
  wire [POS_W-1:0] wpos_next;
  wire [5:0] issued = pk_follow_q ? 6'd0 : pk_total_q;
  wire [2:0] span = (pk_follow_q || pk_total_q == 6'd0) ? 3'd1 :
      {1'b0, pk_total_q[5:4]} + {2'b00, pk_total_q[3:0] != 4'd0};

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
        automatic logic [9:0] tag = pk_query[j*63+53+:10];
        automatic int entry = (int'(pk_entry_q) + rank / 16) % ENTRIES;
        automatic int offset = (int'(tag[9:4]) - int'(pk_entry_q) + ENTRIES) % ENTRIES;
        if (rank >= int'(pk_total_q) || offset >= int'(pk_span_q) || int'(tag[9:4]) != entry ||
            int'(tag[3:0]) != rank % 16)
          tags_ok = 1'b0;
      end
    end
    for (int j = 0; j < 32; j++)
    if (pk_query_valid_q[32+j] && !pk_query_valid_q[j]) second_ok = 1'b0;
  end

  // queried lengths in the groups of eight above each group
  logic above_ok;
  always_comb begin
    above_ok = 1'b1;
    for (int g = 0; g < 6; g++) begin
      automatic int count = 0;
      for (int i = 8 * (g + 1); i < 48; i++) count += int'(pk_queried_q[i]);
      if (int'(pk_group_above_q[g*6+:6]) != count) above_ok = 1'b0;
    end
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

  a_group_above :
  assert property (pk_valid_q |-> above_ok)
  else $error("group counts of the record differ from its queried lengths");

  // The query and entry surpluses leave in the arrival cycle and are
  // checked a cycle later against the record.
  a_credits :
  assert property (pk_valid_q |->
      pk_pcredit_q == 7'(reserve - pk_total_q) && qcredit_q == reserve - issued &&
      ecredit_q == entries - pk_span_q[1:0])
  else $error("credit surpluses %0d/%0d/%0d wrong", pk_pcredit_q, qcredit_q, ecredit_q);

  a_credits_idle :
  assert property (!pk_valid_q |-> pk_pcredit_q == '0)
  else $error("probe-work credits returned with no lookup");

  a_surplus_idle :
  assert property (!in_valid |-> pk_qcredit == '0 && pk_ecredit == '0)
  else $error("query or entry credits returned with no lookup");

  c_follower :
  cover property (pk_valid_q && pk_follow_q);

  c_second_queries :
  cover property ($countones(pk_query_valid_q[63:32]) == 16);

  c_span_three :
  cover property (pk_valid_q && pk_span_q == 3'd3);

endmodule

// Lanes: occupancy, pops, the oldest position and query credits
module jl_bf_lanes_chk #(
    parameter ROWS  = 16,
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
    input wire [       8:0] qcredit_ret,
    input wire [(32*5)-1:0] lane_count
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
      automatic int n = int'(lane_count[l*5+:5]);
      if (n > ROWS) count_ok = 1'b0;
      if (in_load && n + int'(in_valid[l]) + int'(in_valid[32+l]) > ROWS) room_ok = 1'b0;
      if (in_valid[32+l] && !in_valid[l]) pair_ok = 1'b0;
      if (head_valid[l] != (n != 0)) head_ok = 1'b0;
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
  else $error("lane head valid differs from its count");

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
  // once the lanes have been empty for a cycle.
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
      returned <= returned + qcredit_ret;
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
  cover property (lane_count[4:0] >= 5'(ROWS / 2));

  c_lane_full :
  cover property (lane_count[4:0] == 5'(ROWS));

endmodule

// Issue: pops by the port rule, staging, bank room and the oldest head
module jl_bf_issue_chk #(
    parameter TAG_W  = 10,
    parameter QDEPTH = 6
) (
    input wire clk,
    input wire rst_n,

    input wire [               31:0] head_valid,
    input wire [(32*(53+TAG_W))-1:0] head_query,
    input wire [                4:0] oldest_lane,
    input wire [               31:0] head_pop,
    input wire [               31:0] bank_freed,
    input wire [               63:0] stg_valid_q,
    input wire [         (32*3)-1:0] space
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam QUERY_W = 53 + TAG_W;

  // Expected pops: port p of bank b takes the first head of parity p from
  // the oldest lane upward, both ports go with room for two, and with room
  // for one only the earlier of the two.
  logic [31:0] pop_expected;
  int unsigned issued[32];
  logic [63:0] port_expected;
  always_comb begin
    automatic int candidate[32][2];
    automatic int order[32][2];
    pop_expected  = '0;
    port_expected = '0;
    for (int b = 0; b < 32; b++) begin
      candidate[b][0] = -1;
      candidate[b][1] = -1;
      issued[b] = 0;
    end
    for (int k = 31; k >= 0; k--) begin
      automatic int l = (int'(oldest_lane) + k) % 32;
      if (head_valid[l]) begin
        automatic int b = int'(head_query[l*QUERY_W+:5]);
        candidate[b][l%2] = l;
        order[b][l%2] = k;
      end
    end
    for (int b = 0; b < 32; b++) begin
      automatic int room = int'(space[b*3+:3]);
      for (int p = 0; p < 2; p++) begin
        automatic int other = candidate[b][1-p];
        if (candidate[b][p] >= 0 &&
            (room >= 2 || (room == 1 && (other < 0 || order[b][p] < order[b][1-p])))) begin
          pop_expected[candidate[b][p]] = 1'b1;
          port_expected[2*b+p] = 1'b1;
          issued[b]++;
        end
      end
    end
  end

  logic space_ok;
  logic freed_ok;
  always_comb begin
    space_ok = 1'b1;
    freed_ok = 1'b1;
    for (int b = 0; b < 32; b++) begin
      if (space[b*3+:3] > QDEPTH) space_ok = 1'b0;
      if (bank_freed[b] && space[b*3+:3] >= QDEPTH) freed_ok = 1'b0;
    end
  end

  // ports and room count per bank, from the issues and freed entries a cycle before
  logic [63:0] port_expected_q;
  int unsigned space_next_q[32];
  always @(posedge clk) begin
    port_expected_q <= port_expected;
    for (int b = 0; b < 32; b++) space_next_q[b] <= space[b*3+:3] - issued[b] + int'(bank_freed[b]);
  end

  logic [31:0] step_ok;
  always_comb begin
    for (int b = 0; b < 32; b++) step_ok[b] = (int'(space[b*3+:3]) == space_next_q[b]);
  end

  a_pop_valid :
  assert property ((head_pop & ~head_valid) == '0)
  else $error("issue from a lane with no head");

  a_pop_rule :
  assert property (head_pop == pop_expected)
  else $error("lane pops %h, the port rule gives %h", $sampled(head_pop), $sampled(pop_expected));

  a_space_range :
  assert property (space_ok)
  else $error("bank room count over %0d", QDEPTH);

  a_freed_room :
  assert property (freed_ok)
  else $error("entry freed in a bank whose room count is full");

  a_staged :
  assert property ($past(rst_n) |-> stg_valid_q == port_expected_q)
  else $error("staged ports %h, expected %h", stg_valid_q, port_expected_q);

  a_space_step :
  assert property ($past(rst_n) |-> step_ok == '1)
  else $error("bank room count did not follow the issues and freed entries");

  // The head of the oldest lane comes first at its bank, so it issues when its bank has room.
  a_oldest_first :
  assert property (head_valid[oldest_lane] &&
                   space[head_query[oldest_lane*QUERY_W+:5]*3+:3] != 3'd0 |-> head_pop[oldest_lane])
  else $error("head of the oldest lane %0d held back with room in its bank", oldest_lane);

  c_odd_port_alone :
  cover property (stg_valid_q[1] && !stg_valid_q[0]);

  c_two_ports :
  cover property (stg_valid_q[1:0] == 2'b11);

  // two heads of one parity at one bank, of which one waits
  logic same_parity_wait;
  always_comb begin
    same_parity_wait = 1'b0;
    for (int l = 0; l < 32; l++)
    for (int m = l + 2; m < 32; m += 2)
    if (head_valid[l] && head_valid[m] && head_query[l*QUERY_W+:5] == head_query[m*QUERY_W+:5] &&
        space[head_query[l*QUERY_W+:5]*3+:3] >= 3'd2)
      same_parity_wait = 1'b1;
  end

  c_same_parity_wait :
  cover property (same_parity_wait);

  c_bank_full :
  cover property (space[2:0] == 3'd0 && head_valid != '0);
endmodule

bind jl_bf_pack jl_bf_pack_chk #(
    .RA_AW(RA_AW),
    .POS_W(POS_W)
) u_pack_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in_valid),
    .pk_valid_q      (pk_valid_q),
    .pk_query_valid_q(pk_query_valid_q),
    .pk_query        (pk_query),
    .pk_wpos_q       (pk_wpos_q),
    .pk_entry_q      (pk_entry_q),
    .pk_span_q       (pk_span_q),
    .pk_total_q      (pk_total_q),
    .pk_follow_q     (pk_follow_q),
    .pk_queried_q    (pk_queried_q),
    .pk_ctx_q        (pk_ctx_q),
    .pk_group_above_q(pk_group_above_q),
    .pk_pcredit_q    (pk_pcredit_q),
    .pk_qcredit      (pk_qcredit),
    .pk_ecredit      (pk_ecredit)
);

bind jl_bf_lanes jl_bf_lanes_chk #(
    .ROWS (ROWS),
    .POS_W(POS_W)
) u_lanes_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_load     (in_load),
    .in_valid    (in_valid),
    .in_wpos     (in_wpos),
    .head_valid  (head_valid),
    .head_pop    (head_pop),
    .oldest_pos_q({ln_oldest_high_q, oldest_lane_q}),
    .qcredit_ret (qcredit_ret),
    .lane_count  (lane_count)
);

bind jl_bf_issue jl_bf_issue_chk #(
    .TAG_W (TAG_W),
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
