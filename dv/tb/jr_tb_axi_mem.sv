// AXI4 slave memory model with random latency, backpressure and error injection
module jr_tb_axi_mem (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [ 3:0] i_awid,
    input  logic [31:0] i_awaddr,
    input  logic [ 7:0] i_awlen,
    input  logic [ 2:0] i_awsize,
    input  logic [ 1:0] i_awburst,
    input  logic        i_awvalid,
    output logic        o_awready,

    input  logic [127:0] i_wdata,
    input  logic [ 15:0] i_wstrb,
    input  logic         i_wlast,
    input  logic         i_wvalid,
    output logic         o_wready,

    output logic [3:0] o_bid,
    output logic [1:0] o_bresp,
    output logic       o_bvalid,
    input  logic       i_bready,

    input  logic [ 3:0] i_arid,
    input  logic [31:0] i_araddr,
    input  logic [ 7:0] i_arlen,
    input  logic [ 2:0] i_arsize,
    input  logic [ 1:0] i_arburst,
    input  logic        i_arvalid,
    output logic        o_arready,

    output logic [  3:0] o_rid,
    output logic [127:0] o_rdata,
    output logic [  1:0] o_rresp,
    output logic         o_rlast,
    output logic         o_rvalid,
    input  logic         i_rready
);

  import "DPI-C" function void jr_tb_mem_read_beat(
    input int unsigned addr,
    output bit [127:0] data
  );
  import "DPI-C" function void jr_tb_mem_write_beat(
    input int unsigned addr,
    input bit [127:0] data,
    input int unsigned strobe
  );

  localparam int NUM_IDS = 16;

  // Write slave behaviour, from +axi_write=NAME. Every one is a legal AXI4 slave.
  typedef enum {
    WRITE_RANDOM,
    WRITE_WAIT_W,
    WRITE_ONE_BURST,
    WRITE_ADDR_FIRST
  } write_mode_t;

  typedef struct {
    logic [31:0] addr;
    int          len;
    int          id;
    longint      due;
    logic        error;
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } beat_t;

  // Settings, changed by the test between phases
  int            max_latency = 100;
  int            ready_percent = 70;
  int            aw_ready_percent = -1;
  int            valid_percent = 70;
  int            max_reads = 16;
  logic   [31:0] read_error_lo = '1;
  logic   [31:0] read_error_hi = '0;
  logic   [31:0] write_error_lo = '1;
  logic   [31:0] write_error_hi = '0;

  write_mode_t   write_mode = WRITE_RANDOM;
  string         write_mode_name = "random";

  // Statistics
  int            read_bursts = 0;
  int            write_bursts = 0;
  int            read_errors = 0;
  int            write_errors = 0;
  int            max_fetch_outstanding = 0;
  int            aw_waits_for_w = 0;
  int            aw_waits_for_open = 0;
  int            w_beats_ahead = 0;
  int            w_waits_for_aw = 0;
  int            aw_released = 0;

  // Write bounds, set by the testbench: stream writes land in the ring, recon writes in the
  // planes of the running frame
  logic   [31:0] ring_lo = '0;
  int unsigned   ring_bytes = 0;
  logic          planes_on = 1'b0;
  logic   [31:0] plane_base                [2];
  int unsigned   plane_rows                [2];
  int unsigned   plane_row_bytes = 0;
  int unsigned   plane_stride = 1;
  int            bounds_errors = 0;

  // Any write that lands this close to the ring, whatever its ID, must land inside it
  int unsigned   ring_window = 65536;

  // With stream_order on, the strobed bytes of ID 2 must follow each other from burst to
  // burst in AW order and wrap at the ring end
  bit            stream_order = 1'b0;
  longint        stream_next = -1;
  int            order_errors = 0;

  longint        now = 0;
  burst_t        read_queue                [NUM_IDS] [$];
  burst_t        aw_queue                  [      $];
  beat_t         w_queue                   [      $];
  burst_t        b_queue                   [NUM_IDS] [$];
  int            r_beat;
  int            r_id;
  logic          r_busy;
  int            w_beat;
  int            writes_open = 0;
  logic          aw_ready_r;
  logic          data_ahead_r;

  // Write channel stall, printed by the watchdog
  longint        aw_wait_start = -1;
  longint        w_idle_start = 0;

  initial begin
    if ($value$plusargs("axi_write=%s", write_mode_name)) begin
      case (write_mode_name)
        "random": write_mode = WRITE_RANDOM;
        "wait-w": write_mode = WRITE_WAIT_W;
        "one-burst": write_mode = WRITE_ONE_BURST;
        "addr-first": write_mode = WRITE_ADDR_FIRST;
        default: $error("axi: unknown write slave %s", write_mode_name);
      endcase
    end
  end

  // AWREADY waits for WVALID in the wait-w slave. It stops waiting once the whole burst of the
  // next address has arrived, because a master may send a burst's data before its address and
  // then have nothing more to send.
  assign o_awready = aw_ready_r && (write_mode != WRITE_WAIT_W || i_wvalid || data_ahead_r);

  // Bursts that touch [lo, hi] get SLVERR
  function automatic logic in_range(logic [31:0] addr, int len, logic [31:0] lo, logic [31:0] hi);
    logic [31:0] last;
    last = addr + 32'(len * 16 + 15);
    return !(last < lo || addr > hi);
  endfunction

  function automatic void set_ring_bounds(logic [31:0] base, int unsigned size);
    ring_lo = base;
    ring_bytes = size;
    stream_next = -1;
  endfunction

  function automatic void check_stream_order(burst_t aw, int beat, logic [15:0] strb);
    logic [31:0] addr = aw.addr + 32'(beat * 16);
    for (int lane = 0; lane < 16; lane++) begin
      if (strb[lane]) begin
        if (stream_next >= 0 && longint'(addr + 32'(lane)) != stream_next) begin
          order_errors++;
          if (order_errors <= 8)
            $display(
                "axi: stream byte at %h (burst %h, beat %0d of %0d, strobes %h), expected %h next",
                addr + 32'(lane),
                aw.addr,
                beat,
                aw.len + 1,
                strb,
                stream_next
            );
        end
        stream_next = longint'(addr + 32'(lane)) + 1;
        if (ring_bytes != 0 && stream_next == longint'(ring_lo) + longint'(ring_bytes))
          stream_next = longint'(ring_lo);
      end
    end
  endfunction

  // Write data left over with no address, or addresses still owed data
  function automatic string write_leftovers();
    if (w_queue.size() == 0 && aw_queue.size() == 0 && writes_open == 0) return "";
    return $sformatf("%0d beats without an address, %0d addresses owed data, %0d not answered",
                     w_queue.size(), aw_queue.size(), writes_open);
  endfunction

  function automatic void set_plane_bounds(logic on, logic [31:0] luma, logic [31:0] chroma,
                                           int unsigned stride, int unsigned row_bytes,
                                           int unsigned rows);
    planes_on = on;
    plane_base[0] = luma;
    plane_base[1] = chroma;
    plane_rows[0] = rows;
    plane_rows[1] = rows / 2;
    plane_row_bytes = row_bytes;
    plane_stride = (stride == 0) ? 1 : stride;
  endfunction

  function automatic bit in_plane(logic [31:0] addr, int plane);
    int unsigned offset;
    if (addr < plane_base[plane]) return 1'b0;
    offset = addr - plane_base[plane];
    return offset / plane_stride < plane_rows[plane] && offset % plane_stride < plane_row_bytes;
  endfunction

  function automatic bit in_ring(logic [31:0] addr);
    return ring_bytes != 0 && addr >= ring_lo && addr - ring_lo < ring_bytes;
  endfunction

  function automatic bit near_ring(logic [31:0] addr);
    longint low = longint'(ring_lo) - longint'(ring_window);
    longint high = longint'(ring_lo) + longint'(ring_bytes) + longint'(ring_window);
    return ring_bytes != 0 && longint'(addr) >= low && longint'(addr) < high;
  endfunction

  function automatic bit in_bounds(int id, logic [31:0] addr);
    if (id == 2) return in_ring(addr);
    if (near_ring(addr) && !in_ring(addr)) return 1'b0;
    return planes_on && (in_plane(addr, 0) || in_plane(addr, 1));
  endfunction

  // A beat with any byte outside counts once, and the first few are printed
  function automatic void check_bounds(burst_t aw, int beat, logic [15:0] strb);
    logic [31:0] addr;
    logic [15:0] outside = '0;
    addr = aw.addr + 32'(beat * 16);
    for (int lane = 0; lane < 16; lane++)
      outside[lane] = strb[lane] && !in_bounds(aw.id, addr + 32'(lane));
    if (outside != '0) begin
      bounds_errors++;
      if (bounds_errors <= 8)
        $display(
            "axi: write ID %0d at %h, beat %0d of %0d, strobes %h, outside its bounds in lanes %h",
            aw.id,
            aw.addr,
            beat,
            aw.len + 1,
            strb,
            outside
        );
    end
  endfunction

  function automatic int latency();
    return (max_latency > 0) ? int'($urandom_range(max_latency, 0)) : 0;
  endfunction

  // Beats still owed to the addresses taken, once the beats held are matched
  function automatic int w_beats_owed();
    int count = -w_beat - w_queue.size();
    foreach (aw_queue[i]) count += aw_queue[i].len + 1;
    return count;
  endfunction

  function automatic bit data_ahead();
    foreach (w_queue[i]) if (w_queue[i].last) return 1'b1;
    return 1'b0;
  endfunction

  function automatic string write_state();
    return $sformatf(
        "axi write slave %s: AWVALID %0d AWREADY %0d (ID %0d, %h, AWLEN %0d) waiting %0d cycles, WVALID %0d low for %0d cycles, %0d addresses open",
        write_mode_name,
        i_awvalid,
        o_awready,
        i_awid,
        i_awaddr,
        i_awlen,
        aw_wait_start < 0 ? 0 : now - aw_wait_start,
        i_wvalid,
        i_wvalid ? 0 : now - w_idle_start,
        writes_open
    );
  endfunction

  function automatic int aw_percent();
    return (aw_ready_percent < 0) ? ready_percent : aw_ready_percent;
  endfunction

  function automatic int reads_outstanding();
    int count = 0;
    for (int id = 0; id < NUM_IDS; id++) count += read_queue[id].size();
    return count;
  endfunction

  function automatic void set_read_errors(logic [31:0] lo, logic [31:0] hi);
    read_error_lo = lo;
    read_error_hi = hi;
  endfunction

  function automatic void set_write_errors(logic [31:0] lo, logic [31:0] hi);
    write_error_lo = lo;
    write_error_hi = hi;
  endfunction

  // Every channel ready and valid is randomised per cycle
  always @(posedge i_clk) begin
    logic [127:0] data;
    logic         take_r;
    logic         pick;
    int           aw_roll;
    int           w_roll;

    now <= now + 1;
    if (!i_rst_n) begin
      for (int id = 0; id < NUM_IDS; id++) begin
        read_queue[id].delete();
        b_queue[id].delete();
      end
      aw_queue.delete();
      w_queue.delete();
      aw_ready_r <= 1'b0;
      data_ahead_r <= 1'b0;
      writes_open = 0;
      stream_next = -1;
      aw_wait_start = -1;
      w_idle_start = now;
      o_wready  <= 1'b0;
      o_arready <= 1'b0;
      o_rvalid  <= 1'b0;
      o_bvalid  <= 1'b0;
      o_rlast   <= 1'b0;
      r_busy = 1'b0;
      w_beat = 0;

    end else begin
      // write slave statistics
      if (write_mode == WRITE_WAIT_W && i_awvalid && aw_ready_r && !o_awready) aw_waits_for_w++;
      if (write_mode == WRITE_WAIT_W && i_awvalid && o_awready && !i_wvalid) aw_released++;
      if (write_mode == WRITE_ONE_BURST && i_awvalid && writes_open > 0) aw_waits_for_open++;
      if (i_wvalid && o_wready && w_beats_owed() <= 0 && !(i_awvalid && o_awready))
        w_beats_ahead++;
      if (write_mode == WRITE_ADDR_FIRST && i_wvalid && !o_wready && w_beats_owed() <= 0)
        w_waits_for_aw++;

      // read address
      if (i_arvalid && o_arready) begin
        burst_t burst;
        burst.addr = i_araddr;
        burst.len = int'(i_arlen);
        burst.id = int'(i_arid);
        burst.due = now + longint'(latency());
        burst.error = in_range(i_araddr, int'(i_arlen), read_error_lo, read_error_hi);
        read_queue[i_arid].push_back(burst);
        read_bursts++;
        if (burst.error) read_errors++;
        if (read_queue[0].size() > max_fetch_outstanding)
          max_fetch_outstanding = read_queue[0].size();
      end
      o_arready <= ($urandom_range(99) < ready_percent) && reads_outstanding() < max_reads;

      // read data, one burst at a time, in order per ID
      take_r = o_rvalid && i_rready;
      if (take_r) begin
        if (o_rlast) begin
          void'(read_queue[r_id].pop_front());
          r_busy = 1'b0;
        end else begin
          r_beat = r_beat + 1;
        end
      end
      if (!r_busy) begin
        pick = 1'b0;
        for (int id = 0; id < NUM_IDS && !pick; id++) begin
          if (read_queue[id].size() > 0 && read_queue[id][0].due <= now) begin
            r_id   = id;
            r_beat = 0;
            pick   = 1'b1;
          end
        end
        r_busy = pick;
      end
      if (r_busy && (!o_rvalid || take_r)) begin
        if ($urandom_range(99) < valid_percent) begin
          burst_t head;
          head = read_queue[r_id][0];
          jr_tb_mem_read_beat(head.addr + 32'(r_beat * 16), data);
          o_rvalid <= 1'b1;
          o_rid <= 4'(r_id);
          o_rdata <= data;
          o_rresp <= head.error ? 2'b10 : 2'b00;
          o_rlast <= (r_beat == head.len);
        end else begin
          o_rvalid <= 1'b0;
        end
      end else if (!r_busy) begin
        o_rvalid <= 1'b0;
      end

      // write address and data
      if (i_awvalid && o_awready) begin
        burst_t burst;
        burst.addr = i_awaddr;
        burst.len = int'(i_awlen);
        burst.id = int'(i_awid);
        burst.due = 0;
        burst.error = in_range(i_awaddr, int'(i_awlen), write_error_lo, write_error_hi);
        aw_queue.push_back(burst);
        write_bursts++;
        writes_open++;
      end
      if (i_wvalid && o_wready) w_queue.push_back('{i_wdata, i_wstrb, i_wlast});
      if (i_awvalid && !o_awready) begin
        if (aw_wait_start < 0) aw_wait_start = now;
      end else begin
        aw_wait_start = -1;
      end
      if (i_wvalid) w_idle_start = now + 1;

      // Draw the write READYs here, ahead of the response latencies, so that the random slave
      // sees the same sequence for a seed as before the other slaves were added
      aw_roll = int'($urandom_range(99));
      w_roll  = int'($urandom_range(99));

      // Beats are matched to addresses in AW order, so data ahead of its address waits here
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        burst_t aw;
        beat_t  beat;
        aw   = aw_queue[0];
        beat = w_queue.pop_front();
        jr_tb_mem_write_beat(aw.addr + 32'(w_beat * 16), beat.data, 32'(beat.strb));
        check_bounds(aw, w_beat, beat.strb);
        if (stream_order && aw.id == 2) check_stream_order(aw, w_beat, beat.strb);
        assert (beat.last == (w_beat == aw.len))
        else
          $error(
              "axi: WLAST %0d on beat %0d of a %0d-beat burst at %h",
              beat.last,
              w_beat,
              aw.len + 1,
              aw.addr
          );
        if (w_beat == aw.len || beat.last) begin
          burst_t response;
          response = aw;
          response.due = now + longint'(latency());
          b_queue[aw.id].push_back(response);
          if (aw.error) write_errors++;
          void'(aw_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat = w_beat + 1;
        end
      end

      // write response, in order per ID
      if (o_bvalid && i_bready) begin
        void'(b_queue[o_bid].pop_front());
        o_bvalid <= 1'b0;
        writes_open--;
      end

      // The one-burst slave counts only addresses it took and has not answered, because data
      // that comes before its address is no burst yet. The addr-first slave takes a beat only
      // for an address it holds.
      case (write_mode)
        WRITE_ONE_BURST: begin
          aw_ready_r <= (aw_roll < ready_percent) && writes_open == 0;
          o_wready   <= (w_roll < ready_percent);
        end
        WRITE_ADDR_FIRST: begin
          aw_ready_r <= (aw_roll < ready_percent);
          o_wready   <= (w_roll < ready_percent) && w_beats_owed() > 0;
        end
        default: begin
          aw_ready_r <= (aw_roll < aw_percent());
          o_wready   <= (w_roll < ready_percent);
        end
      endcase
      data_ahead_r <= data_ahead();
      if (!o_bvalid || i_bready) begin
        pick = 1'b0;
        for (int id = 0; id < NUM_IDS && !pick; id++) begin
          if (b_queue[id].size() > 0 && b_queue[id][0].due <= now) begin
            pick = 1'b1;
            if ($urandom_range(99) < valid_percent) begin
              o_bvalid <= 1'b1;
              o_bid <= 4'(id);
              o_bresp <= b_queue[id][0].error ? 2'b10 : 2'b00;
            end
          end
        end
      end
    end
  end

  // Protocol checks on the master
  property p_stable(logic valid, logic ready, logic [255:0] payload);
    @(posedge i_clk) disable iff (!i_rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_stable :
  assert property (p_stable(i_awvalid, o_awready, {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst}))
  else $error("axi: AW changed or dropped while not accepted");
  a_w_stable :
  assert property (p_stable(i_wvalid, o_wready, {i_wdata, i_wstrb, i_wlast}))
  else $error("axi: W changed or dropped while not accepted");
  a_ar_stable :
  assert property (p_stable(i_arvalid, o_arready, {i_arid, i_araddr, i_arlen, i_arsize, i_arburst}))
  else $error("axi: AR changed or dropped while not accepted");
  a_b_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_bready))
  else $error("axi: BREADY unknown");

  always @(posedge i_clk) begin
    if (i_rst_n && i_awvalid) begin
      assert (i_awlen <= 8'd15)
      else $error("axi: AWLEN %0d above 15", i_awlen);
      assert (i_awsize == 3'd4 && i_awburst == 2'b01)
      else $error("axi: AW size %0d burst %0d", i_awsize, i_awburst);
      assert (i_awaddr[3:0] == 4'd0)
      else $error("axi: AWADDR %h not 16-byte aligned", i_awaddr);
      assert ((i_awaddr & 32'hFFF) + {i_awlen, 4'hF} <= 32'hFFF)
      else $error("axi: write burst at %h, %0d beats, crosses 4 KB", i_awaddr, i_awlen + 1);
    end
    if (i_rst_n && i_arvalid) begin
      assert (i_arlen <= 8'd15)
      else $error("axi: ARLEN %0d above 15", i_arlen);
      assert (i_arsize == 3'd4 && i_arburst == 2'b01)
      else $error("axi: AR size %0d burst %0d", i_arsize, i_arburst);
      assert (i_araddr[3:0] == 4'd0)
      else $error("axi: ARADDR %h not 16-byte aligned", i_araddr);
      assert ((i_araddr & 32'hFFF) + {i_arlen, 4'hF} <= 32'hFFF)
      else $error("axi: read burst at %h, %0d beats, crosses 4 KB", i_araddr, i_arlen + 1);
      assert (i_arid == 4'd0)
      else $error("axi: read with ID %0d", i_arid);
    end
    if (i_rst_n && i_awvalid) begin
      assert (i_awid == 4'd1 || i_awid == 4'd2)
      else $error("axi: write with ID %0d", i_awid);
    end
    if (i_rst_n) begin
      assert (read_queue[0].size() <= 8)
      else $error("axi: %0d source reads outstanding", read_queue[0].size());
    end
  end

endmodule
