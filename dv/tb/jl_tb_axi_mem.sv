// AXI4 slave memory for the counter regions
module jl_tb_axi_mem (
    input wire clk,
    input wire rst_n,

    input  wire         awvalid,
    output reg          awready,
    input  wire [  3:0] awid,
    input  wire [ 31:0] awaddr,
    input  wire [  7:0] awlen,
    input  wire [  2:0] awsize,
    input  wire [  1:0] awburst,
    input  wire         wvalid,
    output reg          wready,
    input  wire [255:0] wdata,
    input  wire [ 31:0] wstrb,
    input  wire         wlast,
    output reg          bvalid,
    input  wire         bready,
    output reg  [  3:0] bid,
    output reg  [  1:0] bresp,
    input  wire         arvalid,
    output reg          arready,
    input  wire [  3:0] arid,
    input  wire [ 31:0] araddr,
    input  wire [  7:0] arlen,
    input  wire [  2:0] arsize,
    input  wire [  1:0] arburst,
    output reg          rvalid,
    input  wire         rready,
    output reg  [  3:0] rid,
    output reg  [255:0] rdata,
    output reg  [  1:0] rresp,
    output reg          rlast
);

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam bit [1:0] DECERR = 2'b11;

  // backing store by beat address (byte address / 32)
  bit [255:0] store[bit [26:0]];

  // settings
  bit random_fill = 0;
  int stall_percent = 20;
  int latency_min = 1;
  int latency_max = 24;
  bit fixed_latency = 0;
  int fixed_cycles = 100;

  // error injection by beat address or by transaction number
  bit [1:0] read_error_at[bit [26:0]];
  bit [1:0] write_error_at[bit [26:0]];
  bit [1:0] read_error_nth[int];
  bit [1:0] write_error_nth[int];
  int read_count;
  int write_count;
  int read_errors;
  int write_errors;
  int write_beats;
  int protocol_errors;
  int max_reads_outstanding;
  int max_writes_outstanding;

  typedef struct {
    bit [31:0] addr;
    int beats;
    bit [3:0] id;
    bit [1:0] resp;
    longint due;
  } burst_t;

  typedef struct {
    bit [255:0] data;
    bit [31:0] strb;
    bit last;
  } beat_t;

  burst_t aw_q[$];
  beat_t w_q[$];
  burst_t b_q[$];
  burst_t r_q[$];
  int w_beat;
  int outstanding_write[bit [26:0]];
  longint cycle;

  // access for tests
  function automatic bit [255:0] read_beat(bit [31:0] addr);
    bit [26:0] beat = addr[31:5];
    if (store.exists(beat)) return store[beat];
    return '0;
  endfunction

  function automatic bit [31:0] read_u32(bit [31:0] addr);
    bit [255:0] data = read_beat(addr);
    return data[addr[4:2]*32+:32];
  endfunction

  function automatic bit written(bit [31:0] addr);
    return store.exists(addr[31:5]);
  endfunction

  function automatic void write_beat(bit [31:0] addr, bit [255:0] data);
    store[addr[31:5]] = data;
  endfunction

  function automatic void clear_store();
    store.delete();
  endfunction

  function automatic void clear_errors();
    read_error_at.delete();
    write_error_at.delete();
    read_error_nth.delete();
    write_error_nth.delete();
  endfunction

  function automatic void inject_read_error(bit [31:0] addr, bit [1:0] resp = SLVERR);
    read_error_at[addr[31:5]] = resp;
  endfunction

  function automatic void inject_write_error(bit [31:0] addr, bit [1:0] resp = SLVERR);
    write_error_at[addr[31:5]] = resp;
  endfunction

  // n counts transactions from the last reset, starting at 0
  function automatic void inject_read_error_nth(int n, bit [1:0] resp = SLVERR);
    read_error_nth[n] = resp;
  endfunction

  function automatic void inject_write_error_nth(int n, bit [1:0] resp = SLVERR);
    write_error_nth[n] = resp;
  endfunction

  function automatic void set_latency(int low, int high);
    fixed_latency = 0;
    latency_min = low;
    latency_max = high;
  endfunction

  function automatic longint due_time();
    if (fixed_latency) return cycle + fixed_cycles;
    return cycle + $urandom_range(latency_max, latency_min);
  endfunction

  function automatic bit stall();
    return stall_percent > 0 && int'($urandom_range(99)) < stall_percent;
  endfunction

  function automatic void check(bit ok, string text);
    if (!ok) begin
      protocol_errors++;
      $error("counter memory: %s", text);
    end
  endfunction

  function automatic void check_burst(string kind, bit [3:0] id, bit [31:0] addr, bit [7:0] len,
                                      bit [2:0] size, bit [1:0] burst);
    check(id == 0, $sformatf("%s id %0d", kind, id));
    check(size == 3'd5, $sformatf("%s size %0d at %08h", kind, size, addr));
    check(burst == 2'b01, $sformatf("%s burst type %0d at %08h", kind, burst, addr));
    check(addr[4:0] == 0, $sformatf("%s address %08h not beat aligned", kind, addr));
    check(len <= 127, $sformatf("%s length %0d beats at %08h", kind, len + 1, addr));
    check(int'(addr[11:0]) + 32 * (int'(len) + 1) <= 4096,
          $sformatf("%s of %0d beats at %08h crosses 4 KiB", kind, len + 1, addr));
  endfunction

  // every byte, or one aligned 32-bit count
  function automatic bit strobe_ok(bit [31:0] strobe);
    if (strobe == '1) return 1;
    for (int k = 0; k < 8; k++) if (strobe == (32'hF << (4 * k))) return 1;
    return 0;
  endfunction

  function automatic bit [255:0] fill_value();
    if (!random_fill) return '0;
    return {8{$urandom}};
  endfunction

  // previous-cycle copies for stability checks
  reg aw_hold, w_hold, ar_hold;
  reg [46:0] aw_last, ar_last;
  reg [288:0] w_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 0;
      wready <= 0;
      bvalid <= 0;
      arready <= 0;
      rvalid <= 0;
      rlast <= 0;
      bid <= 0;
      rid <= 0;
      bresp <= 0;
      rresp <= 0;
      rdata <= 0;
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      r_q.delete();
      outstanding_write.delete();
      w_beat = 0;
      read_count = 0;
      write_count = 0;
      aw_hold <= 0;
      w_hold <= 0;
      ar_hold <= 0;
    end else begin
      cycle++;

      // valid and payload held until ready
      if (aw_hold) check(awvalid && {awid, awaddr, awlen, awsize} == aw_last[46:0], "AW changed while stalled");
      if (w_hold) check(wvalid && {wdata, wstrb, wlast} == w_last, "W changed while stalled");
      if (ar_hold) check(arvalid && {arid, araddr, arlen, arsize} == ar_last[46:0], "AR changed while stalled");
      aw_hold <= awvalid && !awready;
      w_hold <= wvalid && !wready;
      ar_hold <= arvalid && !arready;
      aw_last <= {awid, awaddr, awlen, awsize};
      w_last <= {wdata, wstrb, wlast};
      ar_last <= {arid, araddr, arlen, arsize};

      // write address
      if (awvalid && awready) begin
        burst_t b;
        check_burst("write", awid, awaddr, awlen, awsize, awburst);
        b.addr = awaddr;
        b.beats = int'(awlen) + 1;
        b.id = awid;
        b.resp = OKAY;
        if (write_error_nth.exists(write_count)) b.resp = write_error_nth[write_count];
        for (int i = 0; i < b.beats; i++) begin
          automatic bit [26:0] beat = awaddr[31:5] + 27'(i);
          if (write_error_at.exists(beat)) b.resp = write_error_at[beat];
          if (outstanding_write.exists(beat)) outstanding_write[beat]++;
          else outstanding_write[beat] = 1;
        end
        write_count++;
        aw_q.push_back(b);
      end

      // write data may come before its address, so beats wait in w_q
      if (wvalid && wready) begin
        beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        w_q.push_back(beat);
        write_beats++;
      end

      // beats are applied only when their burst has no error response
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        automatic beat_t beat = w_q.pop_front();
        automatic bit [26:0] addr = aw_q[0].addr[31:5] + 27'(w_beat);
        bit [255:0] data;
        check(beat.last == (w_beat == aw_q[0].beats - 1),
              $sformatf("wlast %0d on beat %0d of %0d at %08h", beat.last, w_beat + 1, aw_q[0].beats,
                        aw_q[0].addr));
        check(strobe_ok(beat.strb), $sformatf("write strobes %08h at %08h", beat.strb, aw_q[0].addr));
        if (aw_q[0].resp == OKAY) begin
          data = store.exists(addr) ? store[addr] : fill_value();
          for (int i = 0; i < 32; i++) if (beat.strb[i]) data[i*8+:8] = beat.data[i*8+:8];
          if (data == 0 && !random_fill) store.delete(addr);
          else store[addr] = data;
        end
        w_beat++;
        if (w_beat == aw_q[0].beats) begin
          automatic burst_t b = aw_q.pop_front();
          b.due = due_time();
          b_q.push_back(b);
          w_beat = 0;
        end
      end

      // write response
      if (bvalid && bready) begin
        automatic burst_t b = b_q.pop_front();
        for (int i = 0; i < b.beats; i++) begin
          automatic bit [26:0] beat = b.addr[31:5] + 27'(i);
          if (outstanding_write[beat] <= 1) outstanding_write.delete(beat);
          else outstanding_write[beat]--;
        end
      end

      // read address
      if (arvalid && arready) begin
        burst_t r;
        check_burst("read", arid, araddr, arlen, arsize, arburst);
        r.addr = araddr;
        r.beats = int'(arlen) + 1;
        r.id = arid;
        r.resp = OKAY;
        if (read_error_nth.exists(read_count)) r.resp = read_error_nth[read_count];
        for (int i = 0; i < r.beats; i++) begin
          automatic bit [26:0] beat = araddr[31:5] + 27'(i);
          if (read_error_at.exists(beat)) r.resp = read_error_at[beat];
          check(!outstanding_write.exists(beat),
                $sformatf("read of %08h while a write to it waits for its response", {beat, 5'd0}));
        end
        r.due = due_time();
        read_count++;
        r_q.push_back(r);
      end

      // read data
      if (rvalid && rready) begin
        r_q[0].beats--;
        r_q[0].addr += 32;
        if (r_q[0].beats == 0) void'(r_q.pop_front());
      end

      if (b_q.size() > max_writes_outstanding) max_writes_outstanding = b_q.size();
      if (r_q.size() > max_reads_outstanding) max_reads_outstanding = r_q.size();

      // drive the next cycle
      awready <= !stall();
      wready <= !stall();
      arready <= !stall();
      if (!(bvalid && !bready)) begin
        bvalid <= 0;
        if (b_q.size() > 0 && b_q[0].due <= cycle && !stall()) begin
          bvalid <= 1;
          bid <= b_q[0].id;
          bresp <= b_q[0].resp;
          if (b_q[0].resp != OKAY) write_errors++;
        end
      end
      if (!(rvalid && !rready)) begin
        rvalid <= 0;
        if (r_q.size() > 0 && r_q[0].due <= cycle && !stall()) begin
          automatic bit [26:0] beat = r_q[0].addr[31:5];
          rvalid <= 1;
          rid <= r_q[0].id;
          rresp <= r_q[0].resp;
          rlast <= r_q[0].beats == 1;
          if (r_q[0].resp != OKAY) rdata <= '0;
          else if (store.exists(beat)) rdata <= store[beat];
          else begin
            automatic bit [255:0] data = fill_value();
            if (random_fill) store[beat] = data;
            rdata <= data;
          end
          if (r_q[0].resp != OKAY && r_q[0].beats == 1) read_errors++;
        end
      end
    end
  end

endmodule
