// RING_SPACE against a cycle-by-cycle reference of the free space, methods of the test class

// The comparison sees the pointers, the threshold and the size three cycles late
localparam int SPACE_LAG = 3;
localparam int SPACE_SIZE_LAG = 3;

typedef struct {
  longint cycle;
  logic [31:0] value;
} space_sample_t;

// Register values and o_irq of every cycle from the first one logged, the RING_SPACE clears
// by the cycle they take effect in, and RING_WPTR reads
longint space_first = -1;
logic [31:0] space_rptr[$];
logic [31:0] space_thresh[$];
logic [31:0] space_size[$];
bit space_clear[$];
bit space_irq[$];
space_sample_t wptr_reads[$];

// Stream write responses and the ring offset after the bytes of each. Write data follows
// the address order whatever the ID, so the n-th burst of data belongs to the n-th address.
longint stream_responses[$];
logic [31:0] stream_ends[$];
int write_ids[$];
int write_bytes[$];
int stream_bursts[$];
// Cycles of the accepted RING_BASE and RING_SIZE writes, each of which restarts RING_WPTR at 0
longint ring_sets[$];

// Cycles from a stream write response to the RING_WPTR that covers it. Only sequences near a
// response depend on it, and the moving case measures it.
int wptr_delay = 1;

function automatic logic [31:0] byte_merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
  logic [31:0] merged = old;
  for (int b = 0; b < 4; b++) if (strb[b]) merged[b*8+:8] = data[b*8+:8];
  return merged;
endfunction

// Runs from reset to the end of the test. Each edge closes the cycle whose number `cycle`
// still holds, so a write seen here holds from the next cycle on.
task automatic space_recorder();
  logic [31:0] rptr = '0;
  logic [31:0] thresh = '0;
  logic [31:0] size = '0;
  bit clear_next = 1'b0;
  int beat_bytes = 0;
  logic [31:0] stream_end = '0;
  forever begin
    @(posedge clk);
    if (!rst_n) continue;
    if (space_first < 0) space_first = cycle;
    space_rptr.push_back(rptr);
    space_thresh.push_back(thresh);
    space_size.push_back(size);
    space_irq.push_back(irq);
    space_clear.push_back(clear_next);
    clear_next = 1'b0;

    if (psel && penable && pready && !pslverr) begin
      if (pwrite) begin
        if (paddr == 12'(REG_RING_RPTR)) rptr = byte_merge(rptr, pwdata, pstrb);
        if (paddr == 12'(REG_RING_THRESH)) thresh = byte_merge(thresh, pwdata, pstrb);
        if (paddr == 12'(REG_RING_SIZE)) size = byte_merge(size, pwdata, pstrb);
        if (paddr == 12'(REG_RING_SIZE) || paddr == 12'(REG_RING_BASE)) begin
          ring_sets.push_back(cycle);
          stream_end = '0;
        end
        if (paddr == 12'(REG_IRQ_STATUS) && pstrb[0] && (pwdata & IRQ_RING_SPACE) != 0)
          clear_next = 1'b1;
      end else if (paddr == 12'(REG_RING_WPTR)) begin
        wptr_reads.push_back('{cycle, prdata});
      end
    end

    // Stream bytes behind each response
    if (awvalid && awready) begin
      if (awid == 4'd2) stream_bursts.push_back(write_ids.size());
      write_ids.push_back(int'(awid));
    end
    if (wvalid && wready) begin
      beat_bytes += $countones(wstrb);
      if (wlast) begin
        write_bytes.push_back(beat_bytes);
        beat_bytes = 0;
      end
    end
    if (bvalid && bready && bid == 4'd2) begin
      int burst = stream_bursts[stream_responses.size()];
      stream_end = 32'((longint'(stream_end) + write_bytes[burst]) % ring_size);
      stream_responses.push_back(cycle);
      stream_ends.push_back(stream_end);
    end
  end
endtask

// RING_WPTR in a cycle, from the last stream write response that it covers by then. A ring
// write restarts it at 0 from the second cycle after its access phase.
function automatic logic [31:0] wptr_at(longint at, int delay);
  logic [31:0] value = '0;
  longint since = -1;
  foreach (ring_sets[i]) if (ring_sets[i] + 2 <= at) since = ring_sets[i];
  foreach (stream_responses[i]) begin
    if (stream_responses[i] + delay > at) break;
    if (stream_responses[i] > since) value = stream_ends[i];
  end
  return value;
endfunction

function automatic longint free_space(logic [31:0] size, logic [31:0] wptr, logic [31:0] rptr);
  longint used;
  if (size == 0) return 0;
  used = (longint'(wptr) - longint'(rptr)) % longint'(size);
  if (used < 0) used += longint'(size);
  return longint'(size) - used;
endfunction

// Comparison that the block makes in a cycle, from the values that held SPACE_LAG cycles
// earlier
function automatic bit space_compare(longint at);
  int index;
  int size_index;
  index = int'(at - SPACE_LAG - space_first);
  size_index = int'(at - SPACE_SIZE_LAG - space_first);
  return free_space(space_size[size_index], wptr_at(at - SPACE_LAG, wptr_delay),
                    space_rptr[index]) >= longint'(space_thresh[index]);
endfunction

// Predicts RING_SPACE in the cycles first+1 to last from the bit seen in cycle first, with
// IRQ_ENABLE holding only RING_SPACE, compares it with o_irq and returns the bit predicted
// for the last cycle
task automatic space_window(string what, longint first, longint last, output bit predicted);
  bit status;
  bit seen;
  bit earlier;
  bit now;
  int wrong = 0;
  int position;
  string detail = "";
  position = int'(first - space_first);
  status = space_irq[position];
  earlier = space_compare(first);
  for (longint at = first + 1; at <= last; at++) begin
    now = space_compare(at);
    position = int'(at - space_first);
    if (now && !earlier) status = 1'b1;
    else if (space_clear[position]) status = 1'b0;
    earlier = now;
    seen = space_irq[position];
    if (seen != status) begin
      if (wrong == 0)
        detail = $sformatf("first in cycle %0d, %0d after the window opened, o_irq %0d, expected %0d",
                           at, at - first, seen, status);
      wrong++;
    end
  end
  predicted = status;
  check(wrong == 0, $sformatf("%s: o_irq follows the reference in every cycle (%0d cycles differ%s%s)",
                              what, wrong, wrong != 0 ? ", " : "", detail));
endtask

// Writes on consecutive APB transfers, so each lands two cycles after the one before. With
// at_edge the first setup phase starts in the cycle after the current edge.
task automatic space_writes(int unsigned regs[$], logic [31:0] values[$], bit at_edge = 1'b0);
  logic [31:0] unused;
  logic error;
  foreach (regs[i]) begin
    host.transfer(1'b1, 12'(regs[i]), values[i], 4'hF, unused, error, at_edge || i > 0);
    check(error === 1'b0, $sformatf("write %h to %03h answered without PSLVERR", values[i],
                                    regs[i]));
  end
endtask

function automatic string reg_name(int unsigned addr);
  if (addr == REG_RING_RPTR) return "RPTR";
  if (addr == REG_RING_THRESH) return "THRESH";
  if (addr == REG_RING_SIZE) return "SIZE";
  return $sformatf("%03h", addr);
endfunction

// Final RING_SPACE bit and o_irq against the reference, then the bit cleared
task automatic space_final(string what, bit predicted, int expected = -1);
  logic [31:0] value;
  rd(REG_IRQ_STATUS, value);
  check(((value & IRQ_RING_SPACE) != 0) == predicted && irq == predicted, $sformatf(
        "%s: RING_SPACE %0d and o_irq %0d after the writes, reference %0d", what,
        (value & IRQ_RING_SPACE) != 0, irq, predicted));
  if (expected >= 0)
    check(predicted == expected[0], $sformatf("%s: reference gives RING_SPACE %0d, the case needs %0d",
                                          what, predicted, expected));
  if (value & IRQ_RING_SPACE) wr(REG_IRQ_STATUS, IRQ_RING_SPACE);
endtask

// One sequence on the idle block: settle on the start values with RING_SPACE clear, write
// the registers two cycles apart, and check every cycle and the outcome
task automatic space_sequence(string name, logic [31:0] size, logic [31:0] rptr,
                              logic [31:0] thresh, int unsigned regs[$], logic [31:0] values[$],
                              int expected = -1);
  longint first;
  bit predicted;
  string what = name;
  foreach (regs[i]) what = {what, " ", reg_name(regs[i]), "=", $sformatf("%0d", values[i])};
  wr(REG_RING_SIZE, size);
  wr(REG_RING_RPTR, rptr);
  wr(REG_RING_THRESH, thresh);
  wait_cycles(8);
  wr(REG_IRQ_STATUS, IRQ_RING_SPACE);
  wait_cycles(8);
  check(irq == 1'b0, {what, ": RING_SPACE clear before the writes"});
  first = cycle;
  host.lock();
  space_writes(regs, values);
  host.unlock();
  wait_cycles(12);
  space_window(what, first, cycle - 2, predicted);
  space_final(what, predicted, expected);
endtask

// Every order of the writes in regs, from the same start values
task automatic space_orders(string name, logic [31:0] size, logic [31:0] rptr,
                            logic [31:0] thresh, int unsigned regs[$], logic [31:0] values[$]);
  int orders[$][$];
  if (regs.size() == 2) orders = '{'{0, 1}, '{1, 0}};
  else orders = '{'{0, 1, 2}, '{0, 2, 1}, '{1, 0, 2}, '{1, 2, 0}, '{2, 0, 1}, '{2, 1, 0}};
  foreach (orders[o]) begin
    int unsigned ordered_regs[$];
    logic [31:0] ordered_values[$];
    foreach (orders[o][i]) begin
      ordered_regs.push_back(regs[orders[o][i]]);
      ordered_values.push_back(values[orders[o][i]]);
    end
    space_sequence(name, size, rptr, thresh, ordered_regs, ordered_values);
  end
endtask

// RING_WPTR reads on every other cycle while the frame writes, until one delay from the
// response to the pointer explains every read
task automatic measure_wptr_delay();
  logic [31:0] value;
  logic error;
  int candidates[$];
  int responses;
  longint start = cycle;
  responses = stream_responses.size();
  host.lock();
  while (stream_responses.size() < responses + 12 && cycle - start < 60_000)
    host.transfer(1'b0, 12'(REG_RING_WPTR), '0, '0, value, error, 1'b1);
  host.unlock();
  for (int delay = 0; delay <= 6; delay++) begin
    bit consistent = 1'b1;
    foreach (wptr_reads[i]) begin
      if (wptr_reads[i].cycle >= start && wptr_at(wptr_reads[i].cycle, delay) !== wptr_reads[i].value)
        consistent = 1'b0;
    end
    if (consistent) candidates.push_back(delay);
  end
  check(stream_responses.size() >= responses + 12 && candidates.size() == 1, $sformatf(
        "RING_WPTR follows the stream write responses after one delay (%0d responses, delays that fit: %p)",
        stream_responses.size() - responses, candidates));
  if (candidates.size() > 0) wptr_delay = candidates[0];
  $fdisplay(report, "RING_WPTR covers a stream write response %0d cycles after it", wptr_delay);
endtask

// Every RING_WPTR read of the test against the stream bytes whose responses had arrived
function automatic void check_wptr_reads();
  int wrong = 0;
  foreach (wptr_reads[i]) begin
    logic [31:0] expected;
    expected = wptr_at(wptr_reads[i].cycle, wptr_delay);
    if (expected !== wptr_reads[i].value) begin
      if (wrong == 0)
        $display("  RING_WPTR read %0d in cycle %0d, stream bytes give %0d", wptr_reads[i].value,
                 wptr_reads[i].cycle, expected);
      wrong++;
    end
  end
  check(wrong == 0, $sformatf("%0d of %0d RING_WPTR reads differ from the stream bytes written",
                              wrong, wptr_reads.size()));
endfunction

// While the frame writes: settle on a threshold, wait for the next stream write response,
// then after `delay` cycles write the registers two cycles apart
task automatic space_moving(string name, int delay, bit lower_only, bit rptr_first);
  logic [31:0] wptr;
  longint free;
  longint first;
  longint waited;
  bit predicted;
  int unsigned regs[$];
  logic [31:0] values[$];
  int unsigned step;
  string what;

  rd(REG_RING_WPTR, wptr);
  free = free_space(ring_size, wptr, ring_rptr);
  step = 32'((ring_size - free) / 2);
  if (step > 512) step = 512;
  if (lower_only) begin
    // The response takes space below the threshold, and the lower threshold arrives after
    wr(REG_RING_THRESH, 32'(free));
    regs   = '{REG_RING_THRESH};
    values = '{32'(free - 4096)};
  end else if (rptr_first) begin
    // The read pointer lifts the free space over the threshold, and a raise follows
    wr(REG_RING_THRESH, 32'(free + 8));
    regs   = '{REG_RING_RPTR, REG_RING_THRESH};
    values = '{(ring_rptr + step) % ring_size, 32'(free + 8192)};
  end else begin
    wr(REG_RING_THRESH, 32'(free + 8));
    regs   = '{REG_RING_THRESH, REG_RING_RPTR};
    values = '{32'(free + 8192), (ring_rptr + step) % ring_size};
  end
  what = $sformatf("%s, %0d cycles after a stream write response (free %0d)", name, delay,
                   free);
  wait_cycles(5);
  wr(REG_IRQ_STATUS, IRQ_RING_SPACE);

  host.lock();
  waited = cycle;
  do @(posedge clk); while (!(bvalid && bready && bid == 4'd2) && cycle - waited < 100_000);
  if (!(bvalid && bready && bid == 4'd2)) begin
    host.unlock();
    check(1'b0, {what, ": a stream write response to start from"});
    return;
  end
  first = cycle - 1;
  repeat (delay) @(posedge clk);
  space_writes(regs, values, 1'b1);
  host.unlock();
  if (!lower_only) ring_rptr = (ring_rptr + step) % ring_size;
  wait_cycles(12);
  space_window(what, first, cycle - 2, predicted);
  space_final(what, predicted);
endtask

task automatic test_ring_space(string name);
  job_t job = placed_job("ring-space", "testsrc2", 200, 120, 1'b0, 0);
  bit job_ok;
  logic [31:0] wptr;
  int unsigned rptr = REG_RING_RPTR;
  int unsigned thresh = REG_RING_THRESH;
  int unsigned size = REG_RING_SIZE;

  fork
    space_recorder();
  join_none
  wr(REG_IRQ_ENABLE, IRQ_RING_SPACE);
  reader_on = 1'b0;
  wr(REG_RING_BASE, 32'h4000_0000);
  wr(REG_RING_SIZE, 4096);
  rd(REG_RING_WPTR, wptr);
  check(wptr == 0, $sformatf("RING_WPTR %0d after reset", wptr));

  if (name == "idle") begin
    // A 4,096-byte ring with both pointers at 0 before any frame
    space_sequence("raise after the read pointer", 4096, 500, 1000, '{rptr, thresh}, '{2000, 3000},
                   1);
    space_sequence("lower after the read pointer", 4096, 2000, 1000, '{rptr, thresh}, '{500, 400},
                   1);
    space_orders("pointer and threshold", 4096, 500, 1000, '{rptr, thresh}, '{2000, 3000});
    space_orders("pointer and lower threshold", 4096, 2000, 1000, '{rptr, thresh}, '{500, 400});
    space_sequence("read pointer alone", 4096, 500, 1000, '{rptr}, '{2000});
    space_sequence("threshold alone", 4096, 500, 1000, '{thresh}, '{400});
    space_sequence("size alone", 4096, 0, 5000, '{size}, '{8192});

    // With both pointers at 0 the size is the free space
    space_orders("size, pointer and threshold", 4096, 0, 5000, '{size, rptr, thresh},
                 '{8192, 3000, 2500});
    space_orders("size, pointer and threshold down", 8192, 0, 6000, '{size, rptr, thresh},
                 '{4096, 100, 5000});
    space_orders("size and threshold", 4096, 0, 6000, '{size, thresh}, '{8192, 7000});
    space_orders("size and pointer", 8192, 0, 6000, '{size, rptr}, '{4096, 3000});

    // A frame moves RING_WPTR, so that the size enters the free space of a ring in use
    ring_setup(32'h4000_0000, 8192);
    reader_on = 1'b0;
    prepare_job(job, job_ok);
    push_job(job);
    wait_results(1, 400_000, "ring-space frame");
    wr(REG_RESULT_POP, 0);
    rd(REG_RING_WPTR, wptr);
    check(wptr > 1200 && wptr < 4000, $sformatf("the frame left RING_WPTR at %0d", wptr));
    begin
      logic [31:0] low = wptr - 1000;
      space_orders("size, pointer and threshold in use", 8192, low, 7000, '{size, rptr, thresh},
                   '{4096, wptr - 200, 3500});
      space_orders("size, pointer and threshold in use back", 4096, wptr - 200, 3000,
                   '{size, rptr, thresh}, '{8192, low, 7100});
      space_orders("size and pointer in use", 4096, low, 3500, '{size, rptr}, '{8192, wptr});
    end
    check_wptr_reads();
  end else if (name == "moving") begin
    ring_setup(32'h4000_0000, 65536);
    reader_on = 1'b0;
    job.qp = 22;
    prepare_job(job, job_ok);

    // Four frames keep the stream writes coming for every sequence
    for (int i = 0; i < 4; i++) push_job(job);
    measure_wptr_delay();
    for (int delay = 0; delay < 4; delay++) begin
      space_moving("lower behind the write pointer", delay, 1'b1, 1'b0);
      space_moving("read pointer then raise", delay, 1'b0, 1'b1);
      space_moving("raise then read pointer", delay, 1'b0, 1'b0);
    end
    $fdisplay(report, "%0d stream write responses by the end of the sequences at cycle %0d",
              stream_responses.size(), cycle);
    wait_results(4, 1_000_000, "ring-space frames");
    check_wptr_reads();
  end else begin
    check(1'b0, {"unknown ring-space case ", name});
  end
endtask
