// Direct access to the lookup RAMs and a table builder that writes them
`timescale 1ns / 1ps

`define JL_BD_HT(b, w) tb.u_dut.u_prb.g_bank[b].g_way[w].u_ram.g_model.mem
`define JL_BD_BF(b) tb.u_dut.u_bf.g_bank[b].u_ram.g_model.mem

`define JL_BD_HT_RD(b) \
      (b) * 4 + 0: access_data = 128'(`JL_BD_HT(b, 0)[access_addr]); \
      (b) * 4 + 1: access_data = 128'(`JL_BD_HT(b, 1)[access_addr]); \
      (b) * 4 + 2: access_data = 128'(`JL_BD_HT(b, 2)[access_addr]); \
      (b) * 4 + 3: access_data = 128'(`JL_BD_HT(b, 3)[access_addr]);

`define JL_BD_HT_WR(b) \
      (b) * 4 + 0: `JL_BD_HT(b, 0)[access_addr] = access_data[95:0]; \
      (b) * 4 + 1: `JL_BD_HT(b, 1)[access_addr] = access_data[95:0]; \
      (b) * 4 + 2: `JL_BD_HT(b, 2)[access_addr] = access_data[95:0]; \
      (b) * 4 + 3: `JL_BD_HT(b, 3)[access_addr] = access_data[95:0];

`define JL_BD_BF_RD4(b) \
      (b) + 0: access_data = 128'(`JL_BD_BF((b) + 0)[access_addr]); \
      (b) + 1: access_data = 128'(`JL_BD_BF((b) + 1)[access_addr]); \
      (b) + 2: access_data = 128'(`JL_BD_BF((b) + 2)[access_addr]); \
      (b) + 3: access_data = 128'(`JL_BD_BF((b) + 3)[access_addr]);

`define JL_BD_BF_WR4(b) \
      (b) + 0: `JL_BD_BF((b) + 0)[access_addr] = access_data[64:0]; \
      (b) + 1: `JL_BD_BF((b) + 1)[access_addr] = access_data[64:0]; \
      (b) + 2: `JL_BD_BF((b) + 2)[access_addr] = access_data[64:0]; \
      (b) + 3: `JL_BD_BF((b) + 3)[access_addr] = access_data[64:0];

module jl_tb_backdoor;
  import jl_tb_fmt_pkg::*;

  // sizes of the instance under test
  int ht_aw;
  int bf_aw;
  int ht_buckets;
  int bf_words;

  initial begin
    ht_buckets = $size(`JL_BD_HT(0, 0));
    bf_words = $size(`JL_BD_BF(0));
    ht_aw = $clog2(ht_buckets);
    bf_aw = $clog2(bf_words);
  end

  // Every RAM access goes through the one process below and the tasks wait
  // for it. Functions that reach into the design are expanded at each call
  // site by some simulators, which made the testbench too large to compile.
  typedef enum int {
    ACCESS_HT_READ,
    ACCESS_HT_WRITE,
    ACCESS_BF_READ,
    ACCESS_BF_WRITE,
    ACCESS_IDX_READ,
    ACCESS_IDX_WRITE
  } access_e;

  access_e access_op;
  int access_unit;
  int access_addr;
  bit [127:0] access_data;
  bit access_done;
  event access_go;
  semaphore access_lock = new(1);

  // One access, run by the process below or, in Verilator, called directly.
  // Each event handshake costs Verilator a pass of its scheduler, and a
  // table cleared or built in zero time then ran past the convergence limit
  // (DIDNOTCONVERGE), so there the task calls this function instead. The
  // task waits on the lock, so it stays one routine and the function has a
  // single call site.
  function automatic void access_body();
    case (access_op)
      ACCESS_HT_READ:
      case (access_unit)
        `JL_BD_HT_RD(0)
        `JL_BD_HT_RD(1)
        `JL_BD_HT_RD(2)
        `JL_BD_HT_RD(3)
        `JL_BD_HT_RD(4)
        `JL_BD_HT_RD(5)
        `JL_BD_HT_RD(6)
        `JL_BD_HT_RD(7)
        default: access_data = 'x;
      endcase
      ACCESS_HT_WRITE:
      case (access_unit)
        `JL_BD_HT_WR(0)
        `JL_BD_HT_WR(1)
        `JL_BD_HT_WR(2)
        `JL_BD_HT_WR(3)
        `JL_BD_HT_WR(4)
        `JL_BD_HT_WR(5)
        `JL_BD_HT_WR(6)
        `JL_BD_HT_WR(7)
        default: $error("backdoor: no hash-table RAM %0d", access_unit);
      endcase
      ACCESS_BF_READ:
      case (access_unit)
        `JL_BD_BF_RD4(0)
        `JL_BD_BF_RD4(4)
        `JL_BD_BF_RD4(8)
        `JL_BD_BF_RD4(12)
        `JL_BD_BF_RD4(16)
        `JL_BD_BF_RD4(20)
        `JL_BD_BF_RD4(24)
        `JL_BD_BF_RD4(28)
        default: access_data = 'x;
      endcase
      ACCESS_BF_WRITE:
      case (access_unit)
        `JL_BD_BF_WR4(0)
        `JL_BD_BF_WR4(4)
        `JL_BD_BF_WR4(8)
        `JL_BD_BF_WR4(12)
        `JL_BD_BF_WR4(16)
        `JL_BD_BF_WR4(20)
        `JL_BD_BF_WR4(24)
        `JL_BD_BF_WR4(28)
        default: $error("backdoor: no filter bank %0d", access_unit);
      endcase
      ACCESS_IDX_READ:
      case (access_unit)
        0: access_data = 128'(tb.u_dut.u_idx.u_ram_v4_0.g_model.mem[access_addr]);
        1: access_data = 128'(tb.u_dut.u_idx.u_ram_v4_1.g_model.mem[access_addr]);
        2: access_data = 128'(tb.u_dut.u_idx.u_ram_v6_0.g_model.mem[access_addr]);
        default: access_data = 128'(tb.u_dut.u_idx.u_ram_v6_1.g_model.mem[access_addr]);
      endcase
      default:
      case (access_unit)
        0: tb.u_dut.u_idx.u_ram_v4_0.g_model.mem[access_addr] = access_data[48:0];
        1: tb.u_dut.u_idx.u_ram_v4_1.g_model.mem[access_addr] = access_data[48:0];
        2: tb.u_dut.u_idx.u_ram_v6_0.g_model.mem[access_addr] = access_data[81:0];
        default: tb.u_dut.u_idx.u_ram_v6_1.g_model.mem[access_addr] = access_data[81:0];
      endcase
    endcase
  endfunction

  always @(access_go) begin
    access_body();
    access_done = 1'b1;
  end

  task automatic access(input access_e op, input int unit, input int addr, inout bit [127:0] data);
    access_lock.get(1);
    access_op = op;
    access_unit = unit;
    access_addr = addr;
    access_data = data;
`ifdef VERILATOR
    access_body();
`else
    access_done = 1'b0;
    ->access_go;
    wait (access_done);
`endif
    data = access_data;
    access_lock.put(1);
  endtask

  // hash table
  task automatic ht_get(input int bank, input int way, input int bucket,
                         output bit [JL_HT_ENTRY_W-1:0] word);
    bit [127:0] data = '0;
    access(ACCESS_HT_READ, bank * 4 + way, bucket, data);
    word = data[JL_HT_ENTRY_W-1:0];
  endtask

  task automatic ht_put(input int bank, input int way, input int bucket,
                          input bit [JL_HT_ENTRY_W-1:0] word);
    bit [127:0] data = 128'(word);
    access(ACCESS_HT_WRITE, bank * 4 + way, bucket, data);
  endtask

  task automatic ht_write_route(input int bank, input int way, input int bucket, input bit family,
                                input int length, input bit [63:0] prefix, input bit [19:0] next_hop);
    ht_put(bank, way, bucket, ht_encode(family, length, prefix, next_hop));
  endtask

  task automatic ht_flip(input int bank, input int way, input int bucket, input int position);
    bit [JL_HT_ENTRY_W-1:0] word;
    ht_get(bank, way, bucket, word);
    word[position] ^= 1'b1;
    ht_put(bank, way, bucket, word);
  endtask

  // locate a route in its two buckets, found is 0 when it is in neither
  task automatic ht_locate(input bit family, input int length, input bit [63:0] prefix, output bit found,
                         output int bank, output int way, output int bucket);
    hash_t hash = route_hash(family, length, prefix);
    bit [JL_HT_DATA_W-1:0] want = ht_data(1'b1, family, length, prefix, 20'd0);
    bit [JL_HT_DATA_W-1:0] key_bits = '0;
    key_bits[JL_HE_NH_LSB-1:0] = '1;
    found = 1'b0;
    bank = -1;
    way = -1;
    bucket = -1;
    for (int side = 0; side < 2 && !found; side++) begin
      int b = side ? ht_bank_b(hash) : ht_bank_a(hash);
      int k = side ? ht_bucket_b(hash, ht_aw) : ht_bucket_a(hash, ht_aw);
      for (int w = 0; w < JL_HT_WAYS && !found; w++) begin
        bit [JL_HT_ENTRY_W-1:0] word;
        ecc_check_t check;
        ht_get(b, w, k, word);
        check = ht_check(word);
        if (check.result != ECC_UNCORRECTABLE &&
            (check.data[JL_HT_DATA_W-1:0] & key_bits) == (want & key_bits)) begin
          found = 1'b1;
          bank = b;
          way = w;
          bucket = k;
        end
      end
    end
  endtask

  // whole hash table image, index (bank * 4 + way) * buckets + bucket
  bit [JL_HT_ENTRY_W-1:0] snapshot[];

  task automatic ht_snapshot();
    snapshot = new[JL_HT_BANKS * JL_HT_WAYS * ht_buckets];
    for (int b = 0; b < JL_HT_BANKS; b++)
      for (int w = 0; w < JL_HT_WAYS; w++)
        for (int k = 0; k < ht_buckets; k++) ht_get(b, w, k, snapshot[(b*4+w)*ht_buckets+k]);
  endtask

  // number of entries that differ from the snapshot, the first few are printed
  task automatic ht_compare(output int differences);
    differences = 0;
    for (int b = 0; b < JL_HT_BANKS; b++)
      for (int w = 0; w < JL_HT_WAYS; w++)
        for (int k = 0; k < ht_buckets; k++) begin
          bit [JL_HT_ENTRY_W-1:0] now;
          ht_get(b, w, k, now);
          if (now !== snapshot[(b*4+w)*ht_buckets+k]) begin
            if (differences < 8)
              $display("backdoor: bank %0d way %0d bucket %0d was %h now %h", b, w, k,
                       snapshot[(b*4+w)*ht_buckets+k], now);
            differences++;
          end
        end
  endtask

  // filter
  task automatic bf_get(input int bank, input int word, output bit [64:0] value);
    bit [127:0] data = '0;
    access(ACCESS_BF_READ, bank, word, data);
    value = data[64:0];
  endtask

  task automatic bf_put(input int bank, input int word, input bit [64:0] value);
    bit [127:0] data = 128'(value);
    access(ACCESS_BF_WRITE, bank, word, data);
  endtask

  task automatic bf_flip(input int bank, input int word, input int position);
    bit [64:0] value;
    bf_get(bank, word, value);
    value[position] ^= 1'b1;
    bf_put(bank, word, value);
  endtask

  // index, one RAM per family and /16 parity
  task automatic idx_get(input bit family, input bit [15:0] top, output bit [127:0] word);
    word = '0;
    access(ACCESS_IDX_READ, {family, top[0]}, int'(top >> 1), word);
  endtask

  task automatic idx_put(input bit family, input bit [15:0] top, input bit [127:0] word);
    bit [127:0] data = word;
    access(ACCESS_IDX_WRITE, {family, top[0]}, int'(top >> 1), data);
  endtask

  task automatic idx_write_entry(input bit family, input bit [15:0] top, input idx_entry_t entry);
    idx_put(family, top, idx_encode(family, entry));
  endtask

  task automatic idx_flip(input bit family, input bit [15:0] top, input int position);
    bit [127:0] word;
    idx_get(family, top, word);
    word[position] ^= 1'b1;
    idx_put(family, top, word);
  endtask

  // Single reads for light checks. These reach into the design directly and
  // are expanded wherever they are called, so loops should use the tasks.
  function automatic bit [JL_HT_ENTRY_W-1:0] ht_read(int bank, int way, int bucket);
    case (bank * 4 + way)
      0: return `JL_BD_HT(0, 0)[bucket];
      1: return `JL_BD_HT(0, 1)[bucket];
      2: return `JL_BD_HT(0, 2)[bucket];
      3: return `JL_BD_HT(0, 3)[bucket];
      4: return `JL_BD_HT(1, 0)[bucket];
      5: return `JL_BD_HT(1, 1)[bucket];
      6: return `JL_BD_HT(1, 2)[bucket];
      7: return `JL_BD_HT(1, 3)[bucket];
      8: return `JL_BD_HT(2, 0)[bucket];
      9: return `JL_BD_HT(2, 1)[bucket];
      10: return `JL_BD_HT(2, 2)[bucket];
      11: return `JL_BD_HT(2, 3)[bucket];
      12: return `JL_BD_HT(3, 0)[bucket];
      13: return `JL_BD_HT(3, 1)[bucket];
      14: return `JL_BD_HT(3, 2)[bucket];
      15: return `JL_BD_HT(3, 3)[bucket];
      16: return `JL_BD_HT(4, 0)[bucket];
      17: return `JL_BD_HT(4, 1)[bucket];
      18: return `JL_BD_HT(4, 2)[bucket];
      19: return `JL_BD_HT(4, 3)[bucket];
      20: return `JL_BD_HT(5, 0)[bucket];
      21: return `JL_BD_HT(5, 1)[bucket];
      22: return `JL_BD_HT(5, 2)[bucket];
      23: return `JL_BD_HT(5, 3)[bucket];
      24: return `JL_BD_HT(6, 0)[bucket];
      25: return `JL_BD_HT(6, 1)[bucket];
      26: return `JL_BD_HT(6, 2)[bucket];
      27: return `JL_BD_HT(6, 3)[bucket];
      28: return `JL_BD_HT(7, 0)[bucket];
      29: return `JL_BD_HT(7, 1)[bucket];
      30: return `JL_BD_HT(7, 2)[bucket];
      31: return `JL_BD_HT(7, 3)[bucket];
      default: return 'x;
    endcase
  endfunction

  function automatic bit ht_find(bit family, int length, bit [63:0] prefix, output int bank,
                                 output int way, output int bucket);
    hash_t hash = route_hash(family, length, prefix);
    bit [JL_HT_DATA_W-1:0] want = ht_data(1'b1, family, length, prefix, 20'd0);
    bit [JL_HT_DATA_W-1:0] key_bits = '0;
    key_bits[JL_HE_NH_LSB-1:0] = '1;
    bank = -1;
    way = -1;
    bucket = -1;
    for (int side = 0; side < 2; side++) begin
      int b = side ? ht_bank_b(hash) : ht_bank_a(hash);
      int k = side ? ht_bucket_b(hash, ht_aw) : ht_bucket_a(hash, ht_aw);
      for (int w = 0; w < JL_HT_WAYS; w++) begin
        ecc_check_t check = ht_check(ht_read(b, w, k));
        if (check.result != ECC_UNCORRECTABLE &&
            (check.data[JL_HT_DATA_W-1:0] & key_bits) == (want & key_bits)) begin
          bank = b;
          way = w;
          bucket = k;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic bit [64:0] bf_read(int bank, int word);
    case (bank)
      0: return `JL_BD_BF(0)[word];
      1: return `JL_BD_BF(1)[word];
      2: return `JL_BD_BF(2)[word];
      3: return `JL_BD_BF(3)[word];
      4: return `JL_BD_BF(4)[word];
      5: return `JL_BD_BF(5)[word];
      6: return `JL_BD_BF(6)[word];
      7: return `JL_BD_BF(7)[word];
      8: return `JL_BD_BF(8)[word];
      9: return `JL_BD_BF(9)[word];
      10: return `JL_BD_BF(10)[word];
      11: return `JL_BD_BF(11)[word];
      12: return `JL_BD_BF(12)[word];
      13: return `JL_BD_BF(13)[word];
      14: return `JL_BD_BF(14)[word];
      15: return `JL_BD_BF(15)[word];
      16: return `JL_BD_BF(16)[word];
      17: return `JL_BD_BF(17)[word];
      18: return `JL_BD_BF(18)[word];
      19: return `JL_BD_BF(19)[word];
      20: return `JL_BD_BF(20)[word];
      21: return `JL_BD_BF(21)[word];
      22: return `JL_BD_BF(22)[word];
      23: return `JL_BD_BF(23)[word];
      24: return `JL_BD_BF(24)[word];
      25: return `JL_BD_BF(25)[word];
      26: return `JL_BD_BF(26)[word];
      27: return `JL_BD_BF(27)[word];
      28: return `JL_BD_BF(28)[word];
      29: return `JL_BD_BF(29)[word];
      30: return `JL_BD_BF(30)[word];
      31: return `JL_BD_BF(31)[word];
      default: return 'x;
    endcase
  endfunction

  function automatic bit [127:0] idx_read(bit family, bit [15:0] top);
    case ({family, top[0]})
      2'b00: return 128'(tb.u_dut.u_idx.u_ram_v4_0.g_model.mem[top>>1]);
      2'b01: return 128'(tb.u_dut.u_idx.u_ram_v4_1.g_model.mem[top>>1]);
      2'b10: return 128'(tb.u_dut.u_idx.u_ram_v6_0.g_model.mem[top>>1]);
      default: return 128'(tb.u_dut.u_idx.u_ram_v6_1.g_model.mem[top>>1]);
    endcase
  endfunction

  // Table builder. Routes are placed in a shadow table by a cuckoo walk that
  // may go further than the engine's kick limit, so the load reached is the
  // table's own and not the engine's. Counters, length counts, masks and the
  // index expansion follow the rules of the command path.
  localparam int KICK_WALK = 500;

  route_t routes[$];
  int slot_route[];
  int placed;
  int dropped;
  int saturations;
  bit [255:0] fcnt_beat[];
  bit [47:0] idx_mask[2][65536];
  bit [5:0] short_length[2][65536];
  bit short_valid[2][65536];
  bit [19:0] short_next_hop[2][65536];
  int unsigned length_count[bit [23:0]];
  bit placed_key[key_t];

  function automatic int slot_index(int bank, int way, int bucket);
    return (bank * JL_HT_WAYS + way) * ht_buckets + bucket;
  endfunction

  function automatic void table_clear();
    routes.delete();
    slot_route = new[JL_HT_BANKS * JL_HT_WAYS * ht_buckets];
    foreach (slot_route[i]) slot_route[i] = -1;
    fcnt_beat = new[JL_BF_BANKS * bf_words];
    foreach (fcnt_beat[i]) fcnt_beat[i] = '0;
    for (int f = 0; f < 2; f++)
      for (int t = 0; t < 65536; t++) begin
        idx_mask[f][t] = '0;
        short_length[f][t] = '0;
        short_valid[f][t] = 1'b0;
        short_next_hop[f][t] = '0;
      end
    length_count.delete();
    placed_key.delete();
    placed = 0;
    dropped = 0;
    saturations = 0;
  endfunction

  function automatic int free_way(int bank, int bucket);
    for (int w = 0; w < JL_HT_WAYS; w++) if (slot_route[slot_index(bank, w, bucket)] < 0) return w;
    return -1;
  endfunction

  // cuckoo walk in the shadow table, undone when it runs out of kicks
  function automatic bit place(int id);
    int path_slot[$];
    int path_route[$];
    int current = id;
    int from_side = -1;
    for (int kick = 0; kick <= KICK_WALK; kick++) begin
      int side;
      int way;
      int slot;
      int victim;
      for (int s = 0; s < 2; s++) begin
        if (s == from_side) continue;
        way = free_way(routes[current].bank[s], routes[current].bucket[s]);
        if (way >= 0) begin
          slot_route[slot_index(routes[current].bank[s], way, routes[current].bucket[s])] = current;
          return 1'b1;
        end
      end
      if (kick == KICK_WALK) break;
      side = (from_side < 0) ? int'($urandom_range(0, 1)) : 1 - from_side;
      way = $urandom_range(0, JL_HT_WAYS - 1);
      slot = slot_index(routes[current].bank[side], way, routes[current].bucket[side]);
      victim = slot_route[slot];
      path_slot.push_back(slot);
      path_route.push_back(victim);
      slot_route[slot] = current;
      from_side = (routes[victim].bank[0] == routes[current].bank[side] &&
                   routes[victim].bucket[0] == routes[current].bucket[side]) ? 0 : 1;
      current = victim;
    end
    while (path_slot.size() > 0) slot_route[path_slot.pop_back()] = path_route.pop_back();
    return 1'b0;
  endfunction

  // counters and index of one placed route
  function automatic void account(int id);
    route_t route = routes[id];
    bit [15:0] top = top16(route.prefix);
    if (route.length > JL_SHORT_MAX) begin
      hash_t hash = route_hash(route.family, route.length, route.prefix);
      int beat = bf_bank(hash) * bf_words + bf_word(hash, bf_aw);
      bit [63:0] bits = bf_bits(hash);
      bit [23:0] count_key = {route.family, top, 7'(route.length)};
      for (int j = 0; j < 64; j++) begin
        if (bits[j]) begin
          if (fcnt_beat[beat][4*j+:4] == 4'd15) saturations++;
          else fcnt_beat[beat][4*j+:4] += 4'd1;
        end
      end
      if (length_count.exists(count_key)) length_count[count_key]++;
      else length_count[count_key] = 1;
      idx_mask[route.family][top][route.length-17] = 1'b1;
    end else begin
      int span = 1 << (16 - route.length);
      int first = int'(top) & ~(span - 1);
      for (int t = first; t < first + span; t++) begin
        if (!short_valid[route.family][t] || short_length[route.family][t] < route.length) begin
          short_valid[route.family][t] = 1'b1;
          short_length[route.family][t] = 6'(route.length);
          short_next_hop[route.family][t] = route.next_hop;
        end
      end
    end
  endfunction

  // offers one route, returns 1 when it was placed
  function automatic bit table_add(bit family, int length, bit [63:0] prefix, bit [19:0] next_hop);
    route_t route;
    hash_t hash = route_hash(family, length, prefix);
    route.family = family;
    route.length = length;
    route.prefix = prefix & prefix_mask(length);
    route.next_hop = next_hop;
    route.bank[0] = ht_bank_a(hash);
    route.bucket[0] = ht_bucket_a(hash, ht_aw);
    route.bank[1] = ht_bank_b(hash);
    route.bucket[1] = ht_bucket_b(hash, ht_aw);
    routes.push_back(route);
    if (!place(routes.size() - 1)) begin
      void'(routes.pop_back());
      dropped++;
      return 1'b0;
    end
    account(routes.size() - 1);
    placed_key[make_key(family, length, prefix)] = 1'b1;
    placed++;
    return 1'b1;
  endfunction

  // places a route at one way of one of its buckets, returns 0 when taken
  function automatic bit table_add_at(bit family, int length, bit [63:0] prefix, bit [19:0] next_hop,
                                      int side, int way);
    route_t route;
    hash_t hash = route_hash(family, length, prefix);
    int slot;
    route.family = family;
    route.length = length;
    route.prefix = prefix & prefix_mask(length);
    route.next_hop = next_hop;
    route.bank[0] = ht_bank_a(hash);
    route.bucket[0] = ht_bucket_a(hash, ht_aw);
    route.bank[1] = ht_bank_b(hash);
    route.bucket[1] = ht_bucket_b(hash, ht_aw);
    slot = slot_index(route.bank[side], way, route.bucket[side]);
    if (slot_route[slot] >= 0 || placed_key.exists(make_key(family, length, prefix))) return 1'b0;
    routes.push_back(route);
    slot_route[slot] = routes.size() - 1;
    account(routes.size() - 1);
    placed_key[make_key(family, length, prefix)] = 1'b1;
    placed++;
    return 1'b1;
  endfunction

  function automatic int shadow_free_ways(int bank, int bucket);
    int count = 0;
    for (int w = 0; w < JL_HT_WAYS; w++) if (slot_route[slot_index(bank, w, bucket)] < 0) count++;
    return count;
  endfunction

  function automatic real table_load();
    return real'(placed) / real'(JL_HT_BANKS * JL_HT_WAYS * ht_buckets);
  endfunction

  // filter word of a beat, bit set where the counter is nonzero
  function automatic bit [63:0] beat_bits(bit [255:0] beat);
    bit [63:0] bits;
    for (int j = 0; j < 64; j++) bits[j] = beat[4*j+:4] != 4'd0;
    return bits;
  endfunction

  // filter test as a lookup makes it
  function automatic bit filter_positive(bit family, int length, bit [63:0] prefix);
    hash_t hash = route_hash(family, length, prefix);
    bit [63:0] bits = bf_bits(hash);
    bit [63:0] word = beat_bits(fcnt_beat[bf_bank(hash) * bf_words + bf_word(hash, bf_aw)]);
    return (word & bits) == bits;
  endfunction

  function automatic bit [47:0] mask_of(bit family, bit [15:0] top);
    return idx_mask[family][top];
  endfunction

  // writes the shadow table into every lookup RAM
  task automatic table_write_rams();
    bit [JL_HT_ENTRY_W-1:0] empty = ht_empty();
    idx_entry_t entry;
    for (int b = 0; b < JL_HT_BANKS; b++)
      for (int w = 0; w < JL_HT_WAYS; w++)
        for (int k = 0; k < ht_buckets; k++) begin
          int id = slot_route[slot_index(b, w, k)];
          if (id < 0) ht_put(b, w, k, empty);
          else
            ht_put(b, w, k, ht_encode(routes[id].family, routes[id].length, routes[id].prefix,
                                        routes[id].next_hop));
        end
    for (int b = 0; b < JL_BF_BANKS; b++)
      for (int k = 0; k < bf_words; k++) bf_put(b, k, bf_encode(beat_bits(fcnt_beat[b*bf_words+k])));
    for (int f = 0; f < 2; f++)
      for (int t = 0; t < 65536; t++) begin
        entry.short_valid = short_valid[f][t];
        entry.short_length = short_valid[f][t] ? int'(short_length[f][t]) : 0;
        entry.short_next_hop = short_valid[f][t] ? short_next_hop[f][t] : 20'd0;
        entry.mask = idx_mask[f][t];
        idx_write_entry(f[0], 16'(t), entry);
      end
  endtask

  function automatic bit route_placed(bit family, int length, bit [63:0] prefix);
    return placed_key.exists(make_key(family, length, prefix));
  endfunction

  // counter memory image: filter counter beats and length counts
  function automatic void table_write_counters(bit [31:0] fcnt_base, bit [31:0] lcnt_base);
    tb.u_mem.clear_store();
    foreach (fcnt_beat[i])
      if (fcnt_beat[i] != 0)
        tb.u_mem.write_beat(fcnt_addr(fcnt_base, i / bf_words, i % bf_words, bf_words), fcnt_beat[i]);
    foreach (length_count[key]) begin
      bit [31:0] addr = lcnt_addr(lcnt_base, key[23], key[22:7], int'(key[6:0]));
      bit [255:0] beat = tb.u_mem.read_beat(addr);
      beat[addr[4:2]*32+:32] = length_count[key];
      tb.u_mem.write_beat(addr, beat);
    end
  endfunction

  // filter counter beat and length count as the memory holds them
  function automatic bit [255:0] memory_fcnt(bit [31:0] fcnt_base, int bank, int word);
    return tb.u_mem.read_beat(fcnt_addr(fcnt_base, bank, word, bf_words));
  endfunction

  function automatic bit [31:0] memory_lcnt(bit [31:0] lcnt_base, bit family, bit [15:0] top,
                                            int length);
    return tb.u_mem.read_u32(lcnt_addr(lcnt_base, family, top, length));
  endfunction

endmodule

`undef JL_BD_HT_RD
`undef JL_BD_HT_WR
`undef JL_BD_BF_RD4
`undef JL_BD_BF_WR4
