// AXI4 slave memory model with latency, back-pressure, reordering by ID and error injection.
module ck_axi_mem
  import ck_pkg::*;
#(
    parameter type axi_req_t = ck_axi_req_t,
    parameter type axi_rsp_t = ck_axi_rsp_t,
    parameter int unsigned NODE = 0,
    parameter int unsigned MAX_LEN = 7,
    parameter int unsigned MAX_READS = 8,  // bursts in flight from AR to the last R beat
    parameter int unsigned MAX_WRITES = 8  // bursts in flight from AW to B
) (
    input  logic     clk,
    input  logic     rst_n,
    input  axi_req_t axi_req,
    output axi_rsp_t axi_rsp
);

  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam longint unsigned PAGE_BYTES = 4096;

  typedef struct {
    logic [7:0]      id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned ready_cycle;  // first cycle a response may be shown
    logic [1:0]      resp;         // write response
  } burst_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;  // exclusive
    logic [1:0]      resp;
    int              uses;  // negative for no limit
  } error_rule_t;

  // SETTINGS
  int unsigned read_latency = 1;
  int unsigned write_latency = 1;
  int unsigned ready_percent = 100;  // chance per cycle that AR, AW and W are ready
  int unsigned valid_percent = 100;  // chance per cycle that an idle R or B channel starts a beat
  bit out_of_order = 0;
  bit hold_writes = 0;  // AW and W not ready
  bit single_id = 1;  // every burst must use ID 0
  longint unsigned responses_held_until = 0;  // no B shown before this cycle
  bit log_responses = 0;  // keep the cycle of each line's write response
  error_rule_t read_errors[$];
  error_rule_t write_errors[$];

  // Storage is kept per 32-byte line, so that a busy node costs one lookup per beat. Each byte
  // has a 2-bit write count that saturates at 3.
  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] valid;
    logic [2*AXI_STRB_W-1:0] count;
  } line_t;

  // STORAGE
  line_t lines[longint unsigned];
  longint unsigned line_response[longint unsigned];  // cycle of the B handshake, by line
  int unsigned node_id = NODE;  // set at time zero where one build serves many nodes

  // STATE
  burst_t read_queue[$];
  burst_t aw_queue[$];
  ck_axi_w_t w_queue[$];
  burst_t b_queue[$];
  burst_t b_shown;  // burst whose response is on B
  int read_active;  // index in read_queue of the burst on R, or -1
  longint unsigned cycle;
  axi_rsp_t rsp_q;
  axi_req_t req_d;  // request of the previous cycle, for stability checks
  axi_rsp_t rsp_d;
  logic checks_armed;

  // COUNTERS
  int unsigned errors;
  longint unsigned read_bursts;
  longint unsigned write_bursts;
  longint unsigned read_beats;
  longint unsigned write_beats;
  longint unsigned last_ar_cycle;
  longint unsigned write_responses;  // B handshakes
  longint unsigned last_response_cycle;
  longint unsigned last_aw_cycle;  // AW handshake of the last write burst
  longint unsigned last_w_cycle;  // last W beat taken

  // BACKDOOR
  function automatic logic [7:0] peek(input longint unsigned addr);
    longint unsigned line;
    int unsigned b;
    line = addr >> 5;
    b = int'(addr[4:0]);
    if (lines.exists(line) && lines[line].valid[b]) return lines[line].data[8*b+:8];
    return ck_ref_pkg::ck_ref_fill_byte(node_id, addr);
  endfunction

  function automatic void poke(input longint unsigned addr, input logic [7:0] value);
    longint unsigned line;
    int unsigned b;
    line = addr >> 5;
    b = int'(addr[4:0]);
    if (!lines.exists(line)) lines[line] = '{data: '0, valid: '0, count: '0};
    lines[line].data[8*b+:8] = value;
    lines[line].valid[b] = 1'b1;
  endfunction

  function automatic int unsigned writes_at(input longint unsigned addr);
    longint unsigned line;
    line = addr >> 5;
    if (!lines.exists(line)) return 0;
    return int'(lines[line].count[2*int'(addr[4:0])+:2]);
  endfunction

  function automatic void written_addresses(ref longint unsigned list[$]);
    foreach (lines[line]) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        if (lines[line].count[2*b+:2] != 0) list.push_back((line << 5) + longint'(b));
      end
    end
  endfunction

  function automatic void clear_write_log();
    foreach (lines[line]) lines[line].count = '0;
  endfunction

  // The first count bytes of the line at addr hold expected and were written once each.
  function automatic bit line_matches(input longint unsigned addr,
                                      input logic [AXI_DATA_W-1:0] expected,
                                      input int unsigned count);
    longint unsigned line;
    line = addr >> 5;
    if (!lines.exists(line) || addr[4:0] != '0) return 0;
    for (int b = 0; b < int'(count); b++) begin
      if (lines[line].count[2*b+:2] != 2'd1 || lines[line].data[8*b+:8] != expected[8*b+:8])
        return 0;
    end
    return 1;
  endfunction

  // Drops the lines of [low, high) once a long test has checked them, to bound the memory used.
  function automatic void forget(input longint unsigned low, input longint unsigned high);
    for (longint unsigned line = low >> 5; line < (high + 31) >> 5; line++) lines.delete(line);
  endfunction

  // Writes one beat under its strobes and counts the bytes written.
  function automatic void write_beat(input longint unsigned addr, input ck_axi_w_t beat);
    longint unsigned line;
    line = addr >> 5;
    if (!lines.exists(line)) lines[line] = '{data: '0, valid: '0, count: '0};
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if (beat.strb[b]) begin
        lines[line].data[8*b+:8] = beat.data[8*b+:8];
        lines[line].valid[b] = 1'b1;
        if (lines[line].count[2*b+:2] != 2'd3) lines[line].count[2*b+:2] += 2'd1;
      end
    end
  endfunction

  // Errors hit every beat whose address lies in [low, high), for uses beats or for ever.
  function automatic void add_read_error(input longint unsigned low, input longint unsigned high,
                                         input logic [1:0] resp, input int uses = -1);
    read_errors.push_back('{low: low, high: high, resp: resp, uses: uses});
  endfunction

  function automatic void add_write_error(input longint unsigned low, input longint unsigned high,
                                          input logic [1:0] resp, input int uses = -1);
    write_errors.push_back('{low: low, high: high, resp: resp, uses: uses});
  endfunction

  function automatic void set_latency(input int unsigned read_cycles,
                                      input int unsigned write_cycles);
    if (read_cycles < 1 || write_cycles < 1) begin
      $display("%%Error: ck_axi_mem%0d: latency below one cycle", node_id);
      errors++;
    end
    read_latency  = read_cycles < 1 ? 1 : read_cycles;
    write_latency = write_cycles < 1 ? 1 : write_cycles;
  endfunction

  function automatic void set_backpressure(input int unsigned ready_pct,
                                           input int unsigned valid_pct);
    ready_percent = ready_pct;
    valid_percent = valid_pct;
  endfunction

  // Holds every write response, queued or still to come, for the next cycles cycles. A later
  // call replaces the hold.
  function automatic void hold_write_responses(input longint unsigned cycles);
    responses_held_until = cycle + cycles;
  endfunction

  // Holds every write response until the given cycle.
  function automatic void hold_write_responses_until(input longint unsigned when);
    responses_held_until = when;
  endfunction

  // Cycle of the last write response covering [low, high), or zero while one is missing.
  function automatic longint unsigned responded_by(input longint unsigned low,
                                                   input longint unsigned high);
    longint unsigned latest;
    latest = 0;
    for (longint unsigned line = low >> 5; line < (high + 31) >> 5; line++) begin
      if (!line_response.exists(line)) return 0;
      if (line_response[line] > latest) latest = line_response[line];
    end
    return latest;
  endfunction

  function automatic int unsigned responses_waiting();
    return b_queue.size() + ((rsp_q.b_valid === 1'b1) ? 1 : 0);
  endfunction

  function automatic bit idle();
    return read_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
        b_queue.size() == 0;
  endfunction

  function automatic logic [1:0] match_error(ref error_rule_t rules[$],
                                             input longint unsigned addr);
    for (int k = 0; k < rules.size(); k++) begin
      if (addr >= rules[k].low && addr < rules[k].high && rules[k].uses != 0) begin
        if (rules[k].uses > 0) rules[k].uses--;
        return rules[k].resp;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return percent >= 100 || $urandom_range(99, 0) < percent;
  endfunction

  function automatic void fail(input string what);
    errors++;
    $display("%%Error: ck_axi_mem%0d cycle %0d: %s", node_id, cycle, what);
  endfunction

  function automatic void check_ax(input ck_axi_ax_t ax, input string channel);
    longint unsigned first_page;
    longint unsigned last_page;
    first_page = longint'(ax.addr) / PAGE_BYTES;
    last_page  = (longint'(ax.addr) + (longint'(ax.len) + 1) * BEAT_BYTES - 1) / PAGE_BYTES;
    if (ax.len > MAX_LEN) fail($sformatf("%s len %0d above %0d", channel, ax.len, MAX_LEN));
    if (ax.size != 3'd5) fail($sformatf("%s size %0d, expected 32-byte beats", channel, ax.size));
    if (ax.burst != AXI_BURST_INCR) fail($sformatf("%s burst type %0d", channel, ax.burst));
    if (ax.addr[4:0] != '0) fail($sformatf("%s address %h not beat aligned", channel, ax.addr));
    if (single_id && ax.id != '0) fail($sformatf("%s ID %h, expected 0", channel, ax.id));
    if (first_page != last_page) begin
      fail($sformatf("%s burst at %h len %0d crosses 4 KB", channel, ax.addr, ax.len));
    end
  endfunction

  // Picks the next burst to answer: the oldest eligible one, or in out-of-order mode a random
  // eligible one that is the oldest of its ID.
  function automatic int pick(ref burst_t queue[$]);
    int candidates[$];
    for (int k = 0; k < queue.size(); k++) begin
      bit older_same_id;
      older_same_id = 0;
      for (int j = 0; j < k; j++) if (queue[j].id == queue[k].id) older_same_id = 1;
      if (older_same_id || queue[k].ready_cycle > cycle) continue;
      candidates.push_back(k);
      if (!out_of_order) break;
    end
    if (candidates.size() == 0) return -1;
    if (!out_of_order) return candidates[0];
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  // Writes the matched W beats of the oldest AW, and queues its response after the last beat.
  function automatic void drain_writes();
    while (aw_queue.size() != 0 && w_queue.size() != 0) begin
      ck_axi_w_t             beat;
      longint unsigned       beat_addr;
      logic            [1:0] beat_resp;
      beat      = w_queue.pop_front();
      beat_addr = aw_queue[0].addr + longint'(aw_queue[0].beat) * BEAT_BYTES;
      beat_resp = match_error(write_errors, beat_addr);
      if (beat.last != (aw_queue[0].beat == aw_queue[0].len)) begin
        fail($sformatf(
             "WLAST %0d on beat %0d of a burst of %0d at %h",
             beat.last,
             aw_queue[0].beat,
             aw_queue[0].len + 1,
             aw_queue[0].addr
             ));
      end
      if (beat_resp != AXI_RESP_OKAY) begin
        aw_queue[0].resp = beat_resp;
      end else if (beat.strb != '0) begin
        write_beat(beat_addr, beat);
      end
      write_beats++;
      if (aw_queue[0].beat == aw_queue[0].len) begin
        burst_t done;
        done             = aw_queue.pop_front();
        done.ready_cycle = cycle + write_latency - 1;
        b_queue.push_back(done);
      end else begin
        aw_queue[0].beat++;
      end
    end
  endfunction

  function automatic ck_axi_r_t read_beat(input burst_t burst);
    ck_axi_r_t       beat;
    longint unsigned beat_addr;
    beat_addr = burst.addr + longint'(burst.beat) * BEAT_BYTES;
    beat.id   = burst.id;
    beat.last = burst.beat == burst.len;
    beat.resp = match_error(read_errors, beat_addr);
    if (lines.exists(beat_addr >> 5)) begin
      for (int b = 0; b < BEAT_BYTES; b++) beat.data[8*b+:8] = peek(beat_addr + b);
    end else begin
      beat.data = ck_ref_pkg::ck_ref_fill_line(node_id, beat_addr);
    end
    return beat;
  endfunction

  // CHANNELS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      read_active = -1;
      rsp_q <= '0;
      checks_armed <= 1'b0;
    end else begin
      axi_rsp_t next;
      next = rsp_q;

      // Protocol checks on the master's side
      if (checks_armed) begin
        if (req_d.ar_valid && !rsp_d.ar_ready &&
            (!axi_req.ar_valid || axi_req.ar != req_d.ar)) begin
          fail("AR valid dropped or payload changed before ready");
        end
        if (req_d.aw_valid && !rsp_d.aw_ready &&
            (!axi_req.aw_valid || axi_req.aw != req_d.aw)) begin
          fail("AW valid dropped or payload changed before ready");
        end
        if (req_d.w_valid && !rsp_d.w_ready && (!axi_req.w_valid || axi_req.w != req_d.w)) begin
          fail("W valid dropped or payload changed before ready");
        end
      end

      // Valids and readies known once out of reset
      if (checks_armed && $isunknown(
              {axi_req.ar_valid, axi_req.aw_valid, axi_req.w_valid, axi_req.r_ready, axi_req.b_ready}
          )) begin
        fail("AXI valid or ready unknown");
      end

      // Bursts in flight, where a burst that ends at this edge is no longer counted
      if (axi_req.ar_valid && rsp_q.ar_ready &&
          read_queue.size() - int'(rsp_q.r_valid && axi_req.r_ready && rsp_q.r.last) >= MAX_READS)
      begin
        fail($sformatf("AR issued with %0d read bursts in flight", read_queue.size()));
      end
      if (axi_req.aw_valid && rsp_q.aw_ready &&
          aw_queue.size() + b_queue.size() + int'(rsp_q.b_valid && !axi_req.b_ready) >= MAX_WRITES)
      begin
        fail($sformatf("AW issued with %0d write bursts in flight",
                       aw_queue.size() + b_queue.size() + int'(rsp_q.b_valid)));
      end

      // Address and write data
      if (axi_req.ar_valid && rsp_q.ar_ready) begin
        check_ax(axi_req.ar, "AR");
        read_queue.push_back('{id: axi_req.ar.id, addr: longint'(axi_req.ar.addr),
                             len: int'(axi_req.ar.len), beat: 0,
                             ready_cycle: cycle + read_latency - 1, resp: AXI_RESP_OKAY});
        read_bursts++;
        last_ar_cycle = cycle;
      end
      if (axi_req.aw_valid && rsp_q.aw_ready) begin
        check_ax(axi_req.aw, "AW");
        aw_queue.push_back('{id: axi_req.aw.id, addr: longint'(axi_req.aw.addr),
                           len: int'(axi_req.aw.len), beat: 0, ready_cycle: 0,
                           resp: AXI_RESP_OKAY});
        write_bursts++;
        last_aw_cycle = cycle;
      end
      if (axi_req.w_valid && rsp_q.w_ready) begin
        w_queue.push_back(axi_req.w);
        last_w_cycle = cycle;
      end
      drain_writes();

      // Read data
      if (rsp_q.r_valid && axi_req.r_ready) begin
        read_beats++;
        if (read_queue[read_active].beat == read_queue[read_active].len) begin
          read_queue.delete(read_active);
          read_active = -1;
        end else begin
          read_queue[read_active].beat++;
        end
        next.r_valid = 1'b0;
      end
      if (!next.r_valid) begin
        if (read_active < 0 && chance(valid_percent)) read_active = pick(read_queue);
        if (read_active >= 0) begin
          next.r_valid = 1'b1;
          next.r = read_beat(read_queue[read_active]);
        end
      end

      // Write responses
      if (rsp_q.b_valid && axi_req.b_ready) begin
        next.b_valid = 1'b0;
        write_responses++;
        last_response_cycle = cycle;
        if (log_responses) begin
          for (int b = 0; b <= int'(b_shown.len); b++)
            line_response[(b_shown.addr >> 5) + longint'(b)] = cycle;
        end
      end
      if (!next.b_valid && cycle >= responses_held_until && chance(valid_percent)) begin
        int index;
        index = pick(b_queue);
        if (index >= 0) begin
          next.b_valid = 1'b1;
          next.b.id    = b_queue[index].id;
          next.b.resp  = b_queue[index].resp;
          b_shown      = b_queue[index];
          b_queue.delete(index);
        end
      end

      next.ar_ready = chance(ready_percent);
      next.aw_ready = !hold_writes && chance(ready_percent);
      next.w_ready  = !hold_writes && chance(ready_percent);
      rsp_q        <= next;
      checks_armed <= 1'b1;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    req_d <= axi_req;
    rsp_d <= axi_rsp;
  end

  initial cycle = 0;

  // Nothing may be issued while the master is held in reset.
  always @(posedge clk) begin
    if (!rst_n && cycle > 1 && (axi_req.ar_valid === 1'b1 || axi_req.aw_valid === 1'b1 ||
                   axi_req.w_valid === 1'b1)) begin
      fail("address or write valid while the master is in reset");
    end
  end

  assign axi_rsp = rst_n ? rsp_q : '0;

endmodule
