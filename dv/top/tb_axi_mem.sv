// AXI4 memory model
module tb_axi_mem #(
    parameter int NODE = 0
) (
    input  logic         clk,
    input  logic         rst,
    input  logic [  9:0] awid,
    input  logic [ 63:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic         awvalid,
    output logic         awready,
    input  logic [511:0] wdata,
    input  logic [ 63:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  9:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  9:0] arid,
    input  logic [ 63:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arvalid,
    output logic         arready,
    output logic [  9:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);
  import mr_tb_pkg::*;

  typedef struct {
    int id;
    longint unsigned addr;
    int beats;
    int done;
    longint unsigned ready_at;
  } burst_t;

  typedef struct {
    bit [511:0] data;
    bit [63:0]  strb;
    bit         last;
  } beat_t;

  burst_t          reads             [$];
  burst_t          writes            [$];
  burst_t          responses         [$];
  beat_t           beats             [$];
  int              read_current = -1;
  burst_t          b_current;
  longint unsigned cycle;
  int              error_clients     [$];
  int              last_error_clients[$];

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void check_burst(string kind, longint unsigned addr, int len, int size,
                                      int burst);
    check(size == 6, $sformatf("node %0d %s size %0d is the full beat", NODE, kind, size));
    check(burst == 1, $sformatf("node %0d %s burst is INCR", NODE, kind));
    check(addr % 64 == 0, $sformatf("node %0d %s address %h aligned to the beat", NODE, kind, addr
          ));
    check((addr % 4096) + (len + 1) * 64 <= 4096, $sformatf(
          "node %0d %s at %h of %0d beats crosses 4 KB", NODE, kind, addr, len + 1));
  endfunction

  // Extra latency of one burst, drawn only when asked for
  function automatic int jitter();
    if (mem_jitter[NODE] <= 0) return 0;
    return $urandom_range(mem_jitter[NODE]);
  endfunction

  // A B response or read burst waits while a line it covers is held
  function automatic bit line_held(bit write, burst_t b);
    longint unsigned line = b.addr >> 6;
    if (write && mem_hold_b_line[NODE].num() == 0) return 0;
    if (!write && mem_hold_r_line[NODE].num() == 0) return 0;
    for (int i = 0; i < b.beats; i++) begin
      if (write && mem_hold_b_line[NODE].exists(line + i) &&
          mem_hold_b_line[NODE][line+i] > cycle)
        return 1;
      if (!write && mem_hold_r_line[NODE].exists(line + i) &&
          mem_hold_r_line[NODE][line+i] > cycle)
        return 1;
    end
    return 0;
  endfunction

  // Responder writes (PUT data and atomic results) land in windows with remote write or atomic
  // rights only. Check the strobed span of a beat at once, and byte by byte when it fails.
  localparam int CLIENT_PUT = 0;
  localparam int CLIENT_ATOMIC = 3;

  function automatic void check_remote_write(int id, longint unsigned line, bit [63:0] strb);
    int client = id >> 8;
    int first = -1;
    int last = -1;
    int outside = 0;
    if (client != CLIENT_PUT && client != CLIENT_ATOMIC) return;
    if (!engine_keys_known[NODE] || strb == 0) return;
    for (int b = 0; b < 64; b++) begin
      if (!strb[b]) continue;
      if (first < 0) first = b;
      last = b;
    end
    if (remote_writable(NODE, line * 64 + first, line * 64 + last)) return;
    for (int b = first; b <= last; b++)
    if (strb[b] && !remote_writable(NODE, line * 64 + b, line * 64 + b)) outside++;
    check(outside == 0, $sformatf(
          "node %0d responder write (client %0d) at %h lands %0d bytes outside every window with remote write or atomic rights",
          NODE, client, line * 64, outside));
  endfunction

  // Decide once a cycle whether the R beat and B response presented in it are errors. Error
  // cycles come in runs that go on with one half, so that errors of two clients follow each
  // other, and start so that about the set percentage of cycles are in a run. A run starts
  // with one half in a cycle that presents both an R beat and a B response, because such
  // cycles are few and R and B errors must meet in them. Nothing is drawn while errors are
  // off, to keep the random stream of every other test as it was.
  bit error_run;
  int b_next;
  bit r_next;

  function automatic void draw_error_cycle(bit both);
    int pct = mem_error_pct[NODE];
    if (pct <= 0) error_run = 0;
    else if (pct >= 100) error_run = 1;
    else if (error_run) error_run = chance(50);
    else if (both) error_run = chance(50);
    else error_run = $urandom_range(9999) < 5000 * pct / (100 - pct);
  endfunction

  function automatic bit [1:0] draw_resp();
    if (!error_run) return 2'b00;
    return $urandom_range(1) ? 2'b10 : 2'b11;
  endfunction

  // Count a response taken at the port, and note it when it is an error
  function automatic void note_response(bit [1:0] resp, longint unsigned addr, bit write);
    int client = mem_client(addr, write);
    mem_responses[NODE]++;
    if (resp == 0) return;
    mem_errors[NODE]++;
    if (write) mem_b_errors[NODE]++;
    else mem_r_errors[NODE]++;
    mem_client_errors[NODE][client]++;
    error_clients.push_back(client);
  endfunction

  // Note the cycles with an R and a B error, and those whose error comes from another client
  // than an error of the cycle before
  function automatic void note_error_cycle();
    bit switched = 0;
    if (error_clients.size() == 2) begin
      mem_error_pair_cycles[NODE]++;
      foreach (error_clients[i]) mem_pair_client_errors[NODE][error_clients[i]]++;
    end
    foreach (error_clients[i])
    foreach (last_error_clients[j]) if (error_clients[i] != last_error_clients[j]) switched = 1;
    if (switched) mem_error_switch_cycles[NODE]++;
    last_error_clients = error_clients;
    error_clients.delete();
  endfunction

  function automatic void log_access(int kind, burst_t b);
    mem_event_t event_record;
    if (!mem_log_on[NODE]) return;
    event_record.cycle = cycle;
    event_record.kind = kind;
    event_record.line = b.addr >> 6;
    event_record.beats = b.beats;
    mem_log[NODE].push_back(event_record);
  endfunction

  // Pick the oldest entry of a random ready ID, so IDs return out of order. A held entry also
  // holds the later entries of its ID, which AXI returns in order.
  function automatic int pick(ref burst_t list[$], input bit write);
    int candidates[$];
    foreach (list[i]) begin
      bit first_of_id = 1;
      for (int j = 0; j < i; j++) if (list[j].id == list[i].id) first_of_id = 0;
      if (first_of_id && list[i].ready_at <= cycle && !line_held(write, list[i]))
        candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  always @(posedge clk) begin
    cycle = net.cycle;
    if (rst) begin
      reads.delete();
      writes.delete();
      responses.delete();
      beats.delete();
      read_current = -1;
      error_run = 0;
      mem_errors[NODE] = 0;
      mem_errors_base[NODE] = 0;
      error_clients.delete();
      last_error_clients.delete();
      awready <= 0;
      wready <= 0;
      arready <= 0;
      bvalid <= 0;
      rvalid <= 0;
      bid <= 0;
      bresp <= 0;
      rid <= 0;
      rdata <= 0;
      rresp <= 0;
      rlast <= 0;
    end else begin
      // Accept read and write addresses
      if (arvalid && arready) begin
        burst_t b;
        check_burst("read", araddr, arlen, arsize, arburst);
        b.id = arid;
        b.addr = araddr;
        b.beats = arlen + 1;
        b.done = 0;
        b.ready_at = cycle + mem_latency[NODE] + jitter();
        reads.push_back(b);
        mem_reads[NODE]++;
        net.on_read(NODE, araddr, b.beats);
        log_access(MEM_AR, b);
      end
      if (awvalid && awready) begin
        burst_t b;
        check_burst("write", awaddr, awlen, awsize, awburst);
        b.id = awid;
        b.addr = awaddr;
        b.beats = awlen + 1;
        b.done = 0;
        writes.push_back(b);
        mem_writes[NODE]++;
        log_access(MEM_AW, b);
      end
      if (wvalid && wready) begin
        beat_t w;
        w.data = wdata;
        w.strb = wstrb;
        w.last = wlast;
        beats.push_back(w);
      end

      // Apply W beats in AW order
      while (writes.size() > 0 && beats.size() > 0) begin
        automatic beat_t w = beats.pop_front();
        automatic longint unsigned line = (writes[0].addr >> 6) + writes[0].done;
        automatic bit [511:0] old = memories[NODE].read_line(line);
        net.on_cq_write(NODE, line, old, w.data, w.strb);
        check_remote_write(writes[0].id, line, w.strb);
        memories[NODE].write_line(line, w.data, w.strb, 1, cycle);
        writes[0].done++;
        check(w.last == (writes[0].done == writes[0].beats), $sformatf(
              "node %0d WLAST on beat %0d of %0d", NODE, writes[0].done, writes[0].beats));
        if (writes[0].done == writes[0].beats || w.last) begin
          automatic burst_t b = writes.pop_front();
          b.ready_at = cycle + mem_latency[NODE] + jitter();
          responses.push_back(b);
          log_access(MEM_W, b);
        end
      end
      check(beats.size() < 1024, $sformatf("node %0d W beats far ahead of AW", NODE));

      // B channel
      b_next = -1;
      if (bvalid && bready) begin
        bvalid <= 0;
        note_response(bresp, b_current.addr, 1);
        log_access(MEM_B, b_current);
      end
      if ((!bvalid || bready) && !mem_hold_b[NODE] && chance(mem_valid_pct[NODE]))
        b_next = pick(responses, 1);

      // R channel, one burst at a time
      r_next = 0;
      if (rvalid && rready) begin
        rvalid <= 0;
        note_response(rresp, reads[read_current].addr + 64 * reads[read_current].done, 0);
        reads[read_current].done++;
        if (reads[read_current].done == reads[read_current].beats) begin
          log_access(MEM_R, reads[read_current]);
          reads.delete(read_current);
          read_current = -1;
        end
      end
      if ((!rvalid || rready) && chance(mem_valid_pct[NODE])) begin
        if (read_current < 0) read_current = pick(reads, 0);
        r_next = read_current >= 0;
      end

      // Present the next B response and R beat
      draw_error_cycle(b_next >= 0 && r_next);
      if (b_next >= 0) begin
        b_current = responses[b_next];
        bid <= 10'(responses[b_next].id);
        bresp <= draw_resp();
        bvalid <= 1;
        responses.delete(b_next);
      end
      if (r_next) begin
        automatic burst_t b = reads[read_current];
        rid <= 10'(b.id);
        rdata <= memories[NODE].read_line((b.addr >> 6) + b.done);
        rresp <= draw_resp();
        rlast <= (b.done + 1 == b.beats);
        rvalid <= 1;
      end

      note_error_cycle();

      mem_open[NODE] = reads.size() + writes.size() + responses.size() + beats.size();
      awready <= chance(mem_ready_pct[NODE]) && !mem_stall_writes[NODE];
      wready  <= chance(mem_ready_pct[NODE]) && !mem_stall_writes[NODE];
      // Draw for the read address knob only when it is set, so that other runs keep their draws
      arready <= chance(mem_ready_pct[NODE]) &&
          (mem_ar_ready_pct[NODE] >= 100 || chance(mem_ar_ready_pct[NODE]));
    end
  end
endmodule
