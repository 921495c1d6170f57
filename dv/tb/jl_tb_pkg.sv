// Routes, route generator, reference model and scoreboard
package jl_tb_pkg;

  typedef bit [71:0] route_key_t;

  // answer of one table version: match, length, next hop
  typedef struct packed {
    bit match;
    bit [6:0] length;
    bit [19:0] next_hop;
  } answer_t;

  localparam int OP_INSERT = 1;
  localparam int OP_DELETE = 2;
  localparam int OP_MODIFY = 3;
  localparam int OP_CLEAR = 4;

  localparam int ST_OK = 0;
  localparam int ST_EXISTS = 1;
  localparam int ST_NOT_FOUND = 2;
  localparam int ST_TABLE_FULL = 3;
  localparam int ST_BAD_CMD = 4;
  localparam int ST_MEM_ERROR = 5;
  localparam int ST_ECC_ERROR = 6;

  function automatic string status_name(int code);
    case (code)
      ST_OK: return "OK";
      ST_EXISTS: return "EXISTS";
      ST_NOT_FOUND: return "NOT_FOUND";
      ST_TABLE_FULL: return "TABLE_FULL";
      ST_BAD_CMD: return "BAD_CMD";
      ST_MEM_ERROR: return "MEM_ERROR";
      ST_ECC_ERROR: return "ECC_ERROR";
      default: return $sformatf("CODE%0d", code);
    endcase
  endfunction

  function automatic bit [63:0] length_mask(int length);
    if (length <= 0) return 64'd0;
    if (length >= 64) return '1;
    return ~(64'hFFFF_FFFF_FFFF_FFFF >> length);
  endfunction

  function automatic int family_max(bit family);
    return family ? 64 : 32;
  endfunction

  // key form of a lookup address
  function automatic bit [63:0] address_key(bit family, bit [127:0] address);
    return family ? address[127:64] : {address[31:0], 32'd0};
  endfunction

  // a lookup address whose key is `key`, ignored bits filled at random
  function automatic bit [127:0] key_address(bit family, bit [63:0] key);
    bit [127:0] address;
    address = {$urandom, $urandom, $urandom, $urandom};
    if (family) address[127:64] = key;
    else address[31:0] = key[63:32];
    return address;
  endfunction

  function automatic bit [63:0] random_bits64();
    return {$urandom, $urandom};
  endfunction

  function automatic answer_t make_answer(bit match, int length, bit [19:0] next_hop);
    answer_t answer;
    answer.match = match;
    answer.length = match ? length[6:0] : 7'd0;
    answer.next_hop = match ? next_hop : 20'd0;
    return answer;
  endfunction

  class jl_route;
    bit family;
    int length;
    bit [63:0] prefix;
    bit [19:0] next_hop;

    function new(bit family = 0, int length = 0, bit [63:0] prefix = 0, bit [19:0] next_hop = 0);
      this.family = family;
      this.length = length;
      this.prefix = prefix & length_mask(length);
      this.next_hop = next_hop;
    endfunction

    function route_key_t key();
      return {family, length[6:0], prefix};
    endfunction

    function string sprint();
      if (family)
        return $sformatf("v6 %016h/%0d nh %05h", prefix, length, next_hop);
      return $sformatf("v4 %0d.%0d.%0d.%0d/%0d nh %05h", prefix[63:56], prefix[55:48],
                       prefix[47:40], prefix[39:32], length, next_hop);
    endfunction
  endclass

  // binary trie of one family
  class jl_trie_node;
    jl_trie_node child[2];
    bit valid;
    bit [19:0] next_hop;
  endclass

  class jl_trie;
    jl_trie_node root;

    function new();
      root = new();
    endfunction

    function jl_trie_node walk(int length, bit [63:0] prefix, bit create);
      jl_trie_node node = root;
      for (int i = 0; i < length; i++) begin
        bit b = prefix[63-i];
        if (node.child[b] == null) begin
          if (!create) return null;
          node.child[b] = new();
        end
        node = node.child[b];
      end
      return node;
    endfunction

    function bit find(int length, bit [63:0] prefix, output bit [19:0] next_hop);
      jl_trie_node node = walk(length, prefix, 0);
      next_hop = 0;
      if (node == null || !node.valid) return 0;
      next_hop = node.next_hop;
      return 1;
    endfunction

    function void set(int length, bit [63:0] prefix, bit [19:0] next_hop);
      jl_trie_node node = walk(length, prefix, 1);
      node.valid = 1;
      node.next_hop = next_hop;
    endfunction

    function void remove(int length, bit [63:0] prefix);
      jl_trie_node node = walk(length, prefix, 0);
      if (node != null) node.valid = 0;
    endfunction

    function void lookup(bit [63:0] key, int max_length, output bit matched, output int length,
                         output bit [19:0] next_hop);
      jl_trie_node node = root;
      matched = 0;
      length = 0;
      next_hop = 0;
      for (int i = 0; node != null; i++) begin
        if (node.valid) begin
          matched = 1;
          length = i;
          next_hop = node.next_hop;
        end
        if (i == max_length) break;
        node = node.child[key[63-i]];
      end
    endfunction
  endclass

  // the route table: a trie per family and a list for random picks
  class jl_model;
    jl_trie trie[2];
    jl_route routes[$];
    int position[route_key_t];
    int count[2];

    function new();
      clear();
    endfunction

    function void clear();
      trie[0] = new();
      trie[1] = new();
      routes.delete();
      position.delete();
      count = '{0, 0};
    endfunction

    function int size();
      return routes.size();
    endfunction

    function bit find(bit family, int length, bit [63:0] prefix, output bit [19:0] next_hop);
      return trie[family].find(length, prefix & length_mask(length), next_hop);
    endfunction

    // raw edits, no status rules
    function void put(bit family, int length, bit [63:0] prefix, bit [19:0] next_hop);
      jl_route route = new(family, length, prefix, next_hop);
      route_key_t key = route.key();
      trie[family].set(length, route.prefix, next_hop);
      if (position.exists(key)) routes[position[key]].next_hop = next_hop;
      else begin
        position[key] = routes.size();
        routes.push_back(route);
        count[family]++;
      end
    endfunction

    function void take(bit family, int length, bit [63:0] prefix);
      jl_route route = new(family, length, prefix);
      route_key_t key = route.key();
      int at;
      trie[family].remove(length, route.prefix);
      if (!position.exists(key)) return;
      at = position[key];
      position.delete(key);
      if (at != routes.size() - 1) begin
        routes[at] = routes[routes.size()-1];
        position[routes[at].key()] = at;
      end
      void'(routes.pop_back());
      count[family]--;
    endfunction

    function int insert(bit family, int length, bit [63:0] prefix, bit [19:0] next_hop);
      bit [19:0] old;
      if (find(family, length, prefix, old)) return ST_EXISTS;
      put(family, length, prefix, next_hop);
      return ST_OK;
    endfunction

    function int delete_route(bit family, int length, bit [63:0] prefix);
      bit [19:0] old;
      if (!find(family, length, prefix, old)) return ST_NOT_FOUND;
      take(family, length, prefix);
      return ST_OK;
    endfunction

    function int modify(bit family, int length, bit [63:0] prefix, bit [19:0] next_hop);
      bit [19:0] old;
      if (!find(family, length, prefix, old)) return ST_NOT_FOUND;
      put(family, length, prefix, next_hop);
      return ST_OK;
    endfunction

    function void lookup(bit family, bit [63:0] key, output bit [19:0] next_hop,
                         output int length, output bit matched);
      trie[family].lookup(key, family_max(family), matched, length, next_hop);
    endfunction

    function answer_t answer(bit family, bit [63:0] key);
      bit [19:0] next_hop;
      int length;
      bit matched;
      lookup(family, key, next_hop, length, matched);
      return make_answer(matched, length, next_hop);
    endfunction

    function jl_route pick(int family = -1);
      jl_route route;
      if (routes.size() == 0) return null;
      for (int tries = 0; tries < 8; tries++) begin
        route = routes[$urandom_range(routes.size() - 1)];
        if (family < 0 || route.family == family) return route;
      end
      foreach (routes[i]) if (routes[i].family == family) return routes[i];
      return null;
    endfunction
  endclass

  // route lengths drawn from a weighted histogram, optionally nested under
  // installed routes
  class jl_route_gen;
    int weight[2][65];
    int family_weight[2];
    int nest_percent;
    int next_hop_range;

    function new();
      family_weight = '{1, 1};
      nest_percent = 50;
      next_hop_range = 20'hFFFFF;
      foreach (weight[f, l]) weight[f][l] = 0;
    endfunction

    function void set_range(bit family, int low, int high, int value);
      for (int l = low; l <= high && l <= family_max(family); l++) weight[family][l] = value;
    endfunction

    // lines of "F L P" (family 4 or 6, length, percent) and "share F P"
    function bit load(string file_name);
      int fd, family, length, got;
      real percent;
      string line, word;
      fd = $fopen(file_name, "r");
      if (fd == 0) return 0;
      foreach (weight[f, l]) weight[f][l] = 0;
      while (!$feof(fd)) begin
        line = "";
        void'($fgets(line, fd));
        if (line.len() < 2 || line[0] == "#") continue;
        if (line.substr(0, 4) == "share") begin
          got = $sscanf(line, "%s %d %f", word, family, percent);
          if (got == 3 && (family == 4 || family == 6)) family_weight[family == 6] = int'(percent * 100.0);
        end else begin
          got = $sscanf(line, "%d %d %f", family, length, percent);
          if (got == 3 && (family == 4 || family == 6) && length >= 0 && length <= family_max(family == 6))
            weight[family == 6][length] = int'(percent * 100.0);
        end
      end
      $fclose(fd);
      return total(0) + total(1) > 0;
    endfunction

    function int total(bit family);
      int sum = 0;
      for (int l = 0; l <= 64; l++) sum += weight[family][l];
      return sum;
    endfunction

    function int draw_length(bit family);
      int pick = $urandom_range(total(family) - 1);
      for (int l = 0; l <= 64; l++) begin
        if (pick < weight[family][l]) return l;
        pick -= weight[family][l];
      end
      return 0;
    endfunction

    function bit draw_family();
      if (total(0) == 0) return 1;
      if (total(1) == 0) return 0;
      return $urandom_range(family_weight[0] + family_weight[1] - 1) >= family_weight[0];
    endfunction

    // a route not installed in the model
    function jl_route next(jl_model model);
      jl_route route, parent;
      bit family;
      int length;
      bit [63:0] prefix;
      bit [19:0] old;
      for (int tries = 0; tries < 64; tries++) begin
        family = draw_family();
        length = draw_length(family);
        prefix = random_bits64();
        if (int'($urandom_range(99)) < nest_percent) begin
          parent = model.pick(family);
          if (parent != null && parent.length < length)
            prefix = (parent.prefix & length_mask(parent.length)) | (prefix & ~length_mask(parent.length));
          else if (parent != null && parent.length > length)
            prefix = parent.prefix;
        end
        route = new(family, length, prefix, 20'($urandom_range(next_hop_range)));
        if (!model.find(family, length, route.prefix, old)) return route;
      end
      return route;
    endfunction
  endclass

  // one lookup between acceptance and response
  class jl_lookup_rec;
    bit [15:0] tag;
    bit family;
    bit [63:0] key;
    longint accepted;
    bit [19:0] default_nh;
    bit [19:0] defaults[$];
    answer_t allowed[$];
    int id;

    function void allow(answer_t answer);
      foreach (allowed[i]) if (allowed[i] == answer) return;
      allowed.push_back(answer);
    endfunction
  endclass

  // one command between acceptance and status
  class jl_cmd_rec;
    int id;
    bit [127:0] data;
    int op;
    bit family;
    int length;
    bit [63:0] prefix;
    bit [19:0] next_hop;
    bit [15:0] tag;
    int expected;
    bit predicted;
    bit changed;
    bit was_present;
    bit [19:0] old_nh;
    longint accepted;
  endclass

  class jl_scoreboard;
    jl_model model;
    int bucket_aw = 14;
    int max_moves = 3;

    // the model follows every accepted command unless a test edits it itself
    bit auto_model = 1;
    bit allow_error = 0;
    bit allow_table_full = 0;
    // {family, /16} where an error response is allowed when allow_error is 0
    bit error_region[bit [16:0]];

    // A default next hop written while lookups are in flight may be the one
    // in their responses, since the block reads the register when it forms
    // the response.
    bit [19:0] default_coming[2];
    bit default_changing[2];

    int errors;
    int max_reports = 20;

    jl_lookup_rec inflight[$];
    jl_cmd_rec pending[$];
    int cmd_accepted;
    int status_seen;
    int status_code[int];

    // statistics as the block should count them
    longint n_lookups, n_responses, n_match_short, n_match_long, n_default, n_error;
    longint n_cmd_op[5];
    longint n_status[7];
    longint latency_sum;
    int latency_hist[$];

    function new(jl_model model);
      this.model = model;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= max_reports) $error("scoreboard: %s", text);
    endfunction

    function void clear_stats();
      n_lookups = 0;
      n_responses = 0;
      n_match_short = 0;
      n_match_long = 0;
      n_default = 0;
      n_error = 0;
      foreach (n_cmd_op[i]) n_cmd_op[i] = 0;
      foreach (n_status[i]) n_status[i] = 0;
    endfunction

    // everything in flight is lost at reset
    function void flush();
      inflight.delete();
      pending.delete();
      default_changing = '{0, 0};
    endfunction

    // a write of a default next hop register from its first handshake to its response
    function void default_write_started(bit family, bit [19:0] value);
      default_coming[family] = value;
      default_changing[family] = 1;
      foreach (inflight[i]) if (inflight[i].family == family) inflight[i].defaults.push_back(value);
    endfunction

    function void default_write_done(bit family);
      default_changing[family] = 0;
    endfunction

    function bit default_allowed(jl_lookup_rec rec, bit [19:0] next_hop, bit [19:0] default_now);
      if (next_hop == rec.default_nh || next_hop == default_now) return 1;
      foreach (rec.defaults[i]) if (next_hop == rec.defaults[i]) return 1;
      return 0;
    endfunction

    function bit malformed(bit [127:0] data);
      int op = data[3:0];
      bit family = data[4];
      int length = data[11:5];
      bit [63:0] prefix = data[127:64];
      if (op < 1 || op > 4) return 1;
      if (op == OP_CLEAR) return bucket_aw < 14 && (data[80:67] >> bucket_aw) != 0;
      if (length > family_max(family)) return 1;
      if ((prefix & ~length_mask(length)) != 0) return 1;
      if (!family && prefix[31:0] != 0) return 1;
      return 0;
    endfunction

    function void undo(jl_cmd_rec cmd);
      if (!cmd.changed) return;
      if (cmd.was_present) model.put(cmd.family, cmd.length, cmd.prefix, cmd.old_nh);
      else model.take(cmd.family, cmd.length, cmd.prefix);
    endfunction

    function void redo(jl_cmd_rec cmd);
      if (!cmd.changed) return;
      if (cmd.op == OP_DELETE) model.take(cmd.family, cmd.length, cmd.prefix);
      else model.put(cmd.family, cmd.length, cmd.prefix, cmd.next_hop);
    endfunction

    function void lookup_accepted(bit [15:0] tag, bit family, bit [63:0] key, longint cycle,
                                  bit [19:0] default_nh, int id);
      jl_lookup_rec rec = new();
      rec.tag = tag;
      rec.family = family;
      rec.key = key;
      rec.accepted = cycle;
      rec.default_nh = default_nh;
      if (default_changing[family]) rec.defaults.push_back(default_coming[family]);
      rec.id = id;
      rec.allow(model.answer(family, key));

      // commands accepted but without status may not be visible yet
      if (auto_model && pending.size() > 0) begin
        for (int i = pending.size() - 1; i >= 0; i--) begin
          undo(pending[i]);
          rec.allow(model.answer(family, key));
        end
        foreach (pending[i]) redo(pending[i]);
      end
      inflight.push_back(rec);
      n_lookups++;
    endfunction

    function void command_accepted(bit [127:0] data, longint cycle, int id);
      jl_cmd_rec cmd = new();
      bit [19:0] old;
      cmd.id = id;
      cmd.data = data;
      cmd.op = data[3:0];
      cmd.family = data[4];
      cmd.length = data[11:5];
      cmd.tag = data[31:16];
      cmd.next_hop = data[51:32];
      cmd.prefix = data[127:64];
      cmd.accepted = cycle;
      cmd.predicted = auto_model;
      cmd_accepted++;
      n_cmd_op[(cmd.op >= 1 && cmd.op <= 3) ? cmd.op : 4]++;

      if (auto_model) begin
        if (malformed(data)) cmd.expected = ST_BAD_CMD;
        else if (cmd.op == OP_CLEAR) cmd.expected = ST_NOT_FOUND;
        else begin
          cmd.was_present = model.find(cmd.family, cmd.length, cmd.prefix, old);
          cmd.old_nh = old;
          case (cmd.op)
            OP_INSERT: cmd.expected = model.insert(cmd.family, cmd.length, cmd.prefix, cmd.next_hop);
            OP_DELETE: cmd.expected = model.delete_route(cmd.family, cmd.length, cmd.prefix);
            default: cmd.expected = model.modify(cmd.family, cmd.length, cmd.prefix, cmd.next_hop);
          endcase
          cmd.changed = cmd.expected == ST_OK;
        end

        // lookups in flight may see the new version
        if (cmd.changed)
          foreach (inflight[i]) inflight[i].allow(model.answer(inflight[i].family, inflight[i].key));
      end
      pending.push_back(cmd);
    endfunction

    function void status_received(bit [31:0] status, longint cycle);
      jl_cmd_rec cmd;
      int code = status[19:16];
      status_seen++;
      if (code < 7) n_status[code]++;
      if (pending.size() == 0) begin
        fail($sformatf("status %08h with no command outstanding", status));
        return;
      end
      cmd = pending.pop_front();
      status_code[cmd.id] = code;
      if (status[15:0] !== cmd.tag)
        fail($sformatf("status tag %04h, expected %04h (command %0d)", status[15:0], cmd.tag, cmd.id));
      if (status[23:20] !== cmd.data[3:0])
        fail($sformatf("status opcode %0d, expected %0d", status[23:20], cmd.data[3:0]));
      if (status[31:30] !== 0) fail($sformatf("status reserved bits set: %08h", status));
      if (cmd.op != OP_INSERT || code != ST_OK) begin
        if (status[29:24] != 0) fail($sformatf("status %08h reports moves", status));
      end else if (status[29:24] > max_moves)
        fail($sformatf("insert made %0d moves, limit %0d", status[29:24], max_moves));

      if (cmd.predicted && code != cmd.expected) begin
        if (code == ST_TABLE_FULL && cmd.op == OP_INSERT && cmd.expected == ST_OK && allow_table_full) begin
          // the insert never took effect, so take the route back out
          model.take(cmd.family, cmd.length, cmd.prefix);
        end else
          fail($sformatf("command %0d op %0d v%0d len %0d prefix %016h: status %s, expected %s",
                         cmd.id, cmd.op, cmd.family ? 6 : 4, cmd.length, cmd.prefix,
                         status_name(code), status_name(cmd.expected)));
      end
    endfunction

    function void response_received(bit [47:0] rsp, longint cycle, bit [19:0] default_now[2]);
      jl_lookup_rec rec;
      bit [15:0] tag = rsp[15:0];
      bit [19:0] next_hop = rsp[35:16];
      int length = rsp[42:36];
      bit match = rsp[43];
      bit dflt = rsp[44];
      bit error = rsp[45];
      bit family = rsp[46];
      bit ok = 0;
      n_responses++;
      if (inflight.size() == 0) begin
        fail($sformatf("response %012h with no lookup outstanding", rsp));
        return;
      end
      rec = inflight.pop_front();
      latency_sum += cycle - rec.accepted;
      latency_hist.push_back(int'(cycle - rec.accepted));
      if (tag !== rec.tag || family !== rec.family) begin
        fail($sformatf("response tag %04h family %0d, expected tag %04h family %0d", tag, family,
                       rec.tag, rec.family));
        return;
      end
      if (rsp[47] !== 0) fail($sformatf("response %012h has reserved bit 47 set", rsp));

      if (error) begin
        n_error++;
        if (!allow_error && !error_region.exists({rec.family, rec.key[63:48]}))
          fail($sformatf("tag %04h v%0d key %016h: error response %012h", tag, rec.family ? 6 : 4, rec.key, rsp));
        if (match || !dflt || length != 0 || !default_allowed(rec, next_hop, default_now[family]))
          fail($sformatf("tag %04h: malformed error response %012h", tag, rsp));
        return;
      end

      if (match == dflt) begin
        fail($sformatf("tag %04h: match %0d and default %0d", tag, match, dflt));
        return;
      end

      if (match) begin
        if (length <= 16) n_match_short++;
        else n_match_long++;
        foreach (rec.allowed[i])
          if (rec.allowed[i] == make_answer(1, length, next_hop)) ok = 1;
      end else begin
        n_default++;
        if (length == 0 && default_allowed(rec, next_hop, default_now[family]))
          foreach (rec.allowed[i]) if (!rec.allowed[i].match) ok = 1;
      end
      if (!ok) fail($sformatf("lookup v%0d key %016h tag %04h: got %s, allowed %s", family ? 6 : 4,
                              rec.key, tag, show(make_answer(match, length, next_hop), dflt),
                              show_all(rec)));
    endfunction

    function string show(answer_t answer, bit dflt = 0);
      if (!answer.match) return dflt ? "default" : "none";
      return $sformatf("/%0d nh %05h", answer.length, answer.next_hop);
    endfunction

    function string show_all(jl_lookup_rec rec);
      string text = "";
      foreach (rec.allowed[i]) text = {text, (i ? ", " : ""), show(rec.allowed[i], 1)};
      return {"{", text, "}"};
    endfunction

    function int latency_percentile(int percent);
      int sorted[$];
      if (latency_hist.size() == 0) return 0;
      sorted = latency_hist;
      sorted.sort();
      return sorted[(sorted.size() - 1) * percent / 100];
    endfunction
  endclass

  // Memory error statistics. Kinds follow the counters 0x170 to 0x180 and
  // ERR_STATUS bits 0 to 4, and units are the index, the filter and the hash
  // table, each of which logs at most one error a cycle.
  localparam int EK_IDX_CORR = 0;
  localparam int EK_IDX_UNCORR = 1;
  localparam int EK_HT_CORR = 2;
  localparam int EK_HT_UNCORR = 3;
  localparam int EK_BF_PARITY = 4;

  function automatic int error_unit(int kind);
    return kind <= EK_IDX_UNCORR ? 0 : kind == EK_BF_PARITY ? 1 : 2;
  endfunction

  // kind of a log record, -1 for counter memory records
  function automatic int record_kind(bit [31:0] word0);
    case ({word0[19:16], word0[23:20]})
      {4'd0, 4'd1}, {4'd1, 4'd1}: return EK_IDX_CORR;
      {4'd0, 4'd2}, {4'd1, 4'd2}: return EK_IDX_UNCORR;
      {4'd3, 4'd1}: return EK_HT_CORR;
      {4'd3, 4'd2}: return EK_HT_UNCORR;
      {4'd2, 4'd3}: return EK_BF_PARITY;
      default: return -1;
    endcase
  endfunction

  // Expected counts of one stretch of planted errors. Every detected error
  // counts once at its kind, logged or not, so a read of several bad entries
  // in one cycle counts each of them. Where the specification leaves the
  // number of reads free (an engine that may read a bucket again), only the
  // lower bound is set and `open` lifts the upper one.
  class jl_err_stats;
    longint low[5];
    longint high[5];
    bit open[5];
    int min_records[3];

    function new();
      clear();
    endfunction

    function void clear();
      foreach (low[k]) begin
        low[k] = 0;
        high[k] = 0;
        open[k] = 0;
      end
      foreach (min_records[u]) min_records[u] = 0;
    endfunction

    function void expect_errors(int kind, longint count, bit at_least = 0);
      low[kind] += count;
      high[kind] += count;
      if (at_least) open[kind] = 1;
    endfunction

    // reads in separate cycles, each of which logs one record of its unit
    function void expect_records(int unit, int count);
      min_records[unit] += count;
    endfunction

    // counts: 0x170 to 0x180; same_cycle: 0x18C; records: log records by kind;
    // overflow: LOG_OVERFLOW; status: ERR_STATUS. Stats, log and status must
    // have been cleared together at the start of the stretch.
    function void check(bit [31:0] counts[5], bit [31:0] same_cycle, int records[5], bit [31:0] overflow,
                        bit [31:0] status, ref string problems[$]);
      longint total = 0, logged = 0;
      longint unit_count[3] = '{0, 0, 0};
      longint unit_records[3] = '{0, 0, 0};
      int units_hit = 0;
      foreach (counts[k]) begin
        if (counts[k] < low[k] || (!open[k] && counts[k] > high[k]))
          problems.push_back($sformatf("counter %03h is %0d, expected %0d%s", 12'h170 + 12'(4 * k), counts[k],
                                       low[k], open[k] ? " or more" : ""));
        if (status[k] != (counts[k] != 0) || (low[k] > 0 && !status[k]))
          problems.push_back($sformatf("ERR_STATUS bit %0d is %0d with counter %03h at %0d and %0d errors planted",
                                       k, status[k], 12'h170 + 12'(4 * k), counts[k], low[k]));
        if (records[k] > counts[k])
          problems.push_back($sformatf("%0d records of kind counter %03h, which counts only %0d", records[k],
                                       12'h170 + 12'(4 * k), counts[k]));
        total += counts[k];
        logged += records[k];
        unit_count[error_unit(k)] += counts[k];
        unit_records[error_unit(k)] += records[k];
      end
      if (total != logged + overflow + same_cycle)
        problems.push_back($sformatf("%0d errors counted, but %0d logged, %0d lost to a full log and %0d at 0x18C",
                                     total, logged, overflow, same_cycle));
      foreach (unit_count[u]) begin
        if (unit_count[u] > 0) units_hit++;
        if (overflow == 0 && unit_count[u] > 0 && unit_records[u] < (min_records[u] > 0 ? min_records[u] : 1))
          problems.push_back($sformatf("unit %0d logged %0d records, expected at least %0d", u, unit_records[u],
                                       min_records[u] > 0 ? min_records[u] : 1));
      end
      if (same_cycle > total - units_hit)
        problems.push_back($sformatf("0x18C counts %0d of %0d errors in %0d units", same_cycle, total, units_hit));
    endfunction
  endclass

endpackage
