// Bench self-test without the engine
`timescale 1ns / 1ps

// Wait for the edge that completes a handshake, looking at ready between edges
`define WAIT_READY(ready) \
  begin \
    bit seen; \
    do begin \
      @(negedge clk); \
      seen = ready; \
      @(posedge clk); \
    end while (!seen); \
  end

module tb_self;
  import mr_tb_pkg::*;

  logic clk = 0;
  always #0.8695 clk = ~clk;
  always @(posedge clk) net.cycle++;

  logic [1:0] rst;

  // AXI4 master into the memory model of node 0
  logic [9:0] awid, bid, arid, rid;
  logic [63:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [511:0] wdata, rdata;
  logic [63:0] wstrb;

  tb_axi_mem #(
      .NODE(0)
  ) u_mem (
      .clk(clk),
      .rst(rst[0]),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready)
  );

  // Stream source into MAC 0, sink behind MAC 1
  logic [511:0] tx_tdata[2], rx_tdata[2];
  logic [63:0] tx_tkeep[2], rx_tkeep[2];
  logic tx_tvalid[2], tx_tready[2], tx_tlast[2];
  logic rx_tvalid[2], rx_tready[2], rx_tlast[2], rx_tuser[2];

  for (genvar i = 0; i < 2; i++) begin : g_mac
    tb_mac #(
        .NODE(i)
    ) u_mac (
        .clk(clk),
        .rst(rst[i]),
        .tx_tdata(tx_tdata[i]),
        .tx_tkeep(tx_tkeep[i]),
        .tx_tvalid(tx_tvalid[i]),
        .tx_tready(tx_tready[i]),
        .tx_tlast(tx_tlast[i]),
        .rx_tdata(rx_tdata[i]),
        .rx_tkeep(rx_tkeep[i]),
        .rx_tvalid(rx_tvalid[i]),
        .rx_tready(rx_tready[i]),
        .rx_tlast(rx_tlast[i]),
        .rx_tuser(rx_tuser[i])
    );
  end

  frame received[$];
  byte unsigned sink_bytes[$];
  int sink_ready_pct = 100;

  // Collect frames at the RX side of MAC 1
  always @(posedge clk) begin
    if (rx_tvalid[1] && rx_tready[1]) begin
      for (int i = 0; i < 64; i++) if (rx_tkeep[1][i]) sink_bytes.push_back(rx_tdata[1][i*8+:8]);
      if (rx_tlast[1]) begin
        automatic frame f = new();
        f.b = new[sink_bytes.size()];
        foreach (sink_bytes[i]) f.b[i] = sink_bytes[i];
        sink_bytes.delete();
        received.push_back(f);
      end
    end
    rx_tready[1] <= $urandom_range(99) < sink_ready_pct;
    rx_tready[0] <= 1;
  end


  // Present one frame on the TX stream of MAC 0; stop early to model a cut
  task automatic send_frame(frame f, int stop_after_beats = -1);
    int beats = (f.b.size() + 63) / 64;
    @(posedge clk);
    for (int beat = 0; beat < beats; beat++) begin
      int count = f.b.size() - beat * 64;
      if (stop_after_beats >= 0 && beat == stop_after_beats) begin
        tx_tvalid[0] <= 0;
        rst[0] <= 1;
        return;
      end
      if (count > 64) count = 64;
      for (int i = 0; i < 64; i++) tx_tdata[0][i*8+:8] <= (i < count) ? f.b[beat*64+i] : 8'h00;
      tx_tkeep[0]  <= (count == 64) ? {64{1'b1}} : ((64'd1 << count) - 1);
      tx_tlast[0]  <= (beat == beats - 1);
      tx_tvalid[0] <= 1;
      `WAIT_READY(tx_tready[0])
    end
    tx_tvalid[0] <= 0;
  endtask

  function automatic byte_list_t one_set(byte unsigned a);
    byte_list_t list;
    list.push_back(a);
    return list;
  endfunction

  function automatic byte_list_t two_set(byte unsigned a, byte unsigned b);
    byte_list_t list;
    list.push_back(a);
    list.push_back(b);
    return list;
  endfunction

  function automatic void expect_set(image_model im, longint unsigned addr, byte_list_t expected,
                                     string what);
    byte_list_t seen = im.get(addr);
    bit same = seen.size() == expected.size();
    foreach (expected[i]) if (!list_has(seen, expected[i])) same = 0;
    check(same, $sformatf("%s: byte %h holds %p, hand-worked %p", what, addr, seen, expected));
  endfunction

  // One validation case worked by hand
  typedef struct {
    int opcode;
    int high;
    int fence;
    int inline_data;
    int reserved;
    int blocks;
    int dest;
    int length;
    longint unsigned raddr;
    int mtu;
    int status;
    int occupied;
  } case_t;

  //--------------------------------------------------------------------------
  // Reference model against hand-worked cases
  //--------------------------------------------------------------------------
  task automatic self_validation();
    case_t cases[$] = '{
        '{1, 0, 0, 0, 0, 1, 1, 64, 0, 4096, ST_OK, 1},
        '{5, 0, 0, 0, 0, 1, 1, 64, 0, 4096, ST_BAD_OPCODE, 1},
        '{2, 1, 0, 0, 0, 1, 40, 0, 0, 4096, ST_BAD_OPCODE, 1},
        '{2, 0, 0, 1, 0, 1, 1, 64, 0, 4096, ST_BAD_FLAGS, 1},
        '{1, 0, 0, 0, 8, 1, 1, 64, 0, 4096, ST_BAD_FLAGS, 1},
        '{0, 0, 0, 1, 0, 1, 1, 0, 0, 4096, ST_BAD_FLAGS, 1},
        '{2, 0, 0, 0, 0, 0, 1, 64, 0, 4096, ST_BAD_BLOCKS, 1},
        '{2, 0, 0, 0, 0, 7, 1, 64, 0, 4096, ST_BAD_BLOCKS, 1},
        '{1, 0, 0, 0, 0, 3, 1, 64, 0, 4096, ST_BAD_BLOCKS, 3},
        '{1, 0, 0, 1, 0, 3, 1, 33, 0, 4096, ST_OK, 3},
        '{1, 0, 0, 1, 0, 2, 1, 32, 0, 4096, ST_OK, 2},
        '{1, 0, 0, 1, 0, 2, 1, 33, 0, 4096, ST_BAD_BLOCKS, 2},
        '{1, 0, 0, 1, 0, 4, 1, 100, 0, 4096, ST_BAD_BLOCKS, 4},
        '{1, 0, 0, 1, 0, 1, 1, 0, 0, 4096, ST_BAD_LENGTH, 1},
        '{2, 0, 0, 0, 0, 1, 1, 4097, 0, 4096, ST_BAD_LENGTH, 1},
        '{1, 0, 0, 0, 0, 1, 1, 4096, 0, 4096, ST_OK, 1},
        '{3, 0, 0, 0, 0, 1, 1, 8, 4, 4096, ST_BAD_ALIGN, 1},
        '{4, 0, 0, 0, 0, 1, 1, 4, 4, 4096, ST_BAD_LENGTH, 1},
        '{3, 0, 0, 0, 0, 1, 1, 8, 8, 4096, ST_OK, 1},
        '{2, 0, 0, 0, 0, 1, 32, 8, 0, 4096, ST_BAD_DEST, 1},
        '{2, 0, 0, 0, 0, 1, 3, 8, 0, 4096, ST_DEST_NOT_UP, 1},
        '{1, 0, 0, 0, 0, 1, 1, 1024, 0, 1024, ST_OK, 1},
        '{1, 0, 0, 0, 0, 1, 1, 1025, 0, 1024, ST_OVER_MTU, 1},
        '{2, 0, 0, 0, 0, 1, 1, 1009, 0, 1024, ST_OK, 1},
        '{2, 0, 0, 0, 0, 1, 1, 993, 0, 1000, ST_OVER_MTU, 1},
        '{2, 0, 0, 0, 0, 1, 1, 992, 0, 1000, ST_OK, 1},
        '{3, 0, 0, 0, 0, 1, 1, 8, 0, 16, ST_OK, 1},
        '{0, 0, 0, 0, 0, 2, 1, 0, 0, 4096, ST_BAD_BLOCKS, 2},
        '{0, 0, 1, 0, 0, 1, 200, 0, 3, 4096, ST_OK, 1},
        '{7, 0, 0, 1, 0, 9, 77, 0, 3, 4096, ST_BAD_OPCODE, 1}
    };
    foreach (cases[i]) begin
      wqe w = new(0);
      int occupied, status;
      w.opcode = cases[i].opcode;
      w.opcode_high = cases[i].high;
      w.fence = cases[i].fence;
      w.inline_data = cases[i].inline_data;
      w.flag_reserved = cases[i].reserved;
      w.blocks = cases[i].blocks;
      w.dest = cases[i].dest;
      w.length = cases[i].length;
      w.raddr = cases[i].raddr;
      status = validate_wqe(w, w.dest == 1 || w.dest == 40, cases[i].mtu, occupied);
      check(status == cases[i].status && occupied == cases[i].occupied, $sformatf(
            "validation case %0d: status %h blocks %0d, hand-worked %h blocks %0d",
            i,
            status,
            occupied,
            cases[i].status,
            cases[i].occupied
            ));
    end
  endtask

  task automatic self_resolve();
    sparse_mem memories_local[MAX_NODES];
    ref_model m;
    wqe list[$];
    wqe w;
    longint unsigned l = LOCAL_BASE, t = target_base(0);
    memories_local[0] = new(0);
    memories_local[1] = new(1);
    m = new(memories_local, 2);
    for (int i = 0; i < 8; i++) begin
      m.backdoor(0, l + i, 8'(10 + i));
      m.backdoor(1, t + i, 8'(20 + i));
    end

    // Two PUTs overlap in one epoch
    w = new(0);
    w.opcode = OP_PUT;
    w.dest = 1;
    w.length = 2;
    w.raddr = t;
    w.laddr = l;
    w.epoch = 0;
    list.push_back(w);
    w = new(0);
    w.opcode = OP_PUT;
    w.dest = 1;
    w.length = 2;
    w.raddr = t + 1;
    w.inline_data = 1;
    w.epoch = 0;
    w.data = '{90, 91};
    list.push_back(w);

    // GET and PUT on the same bytes in the next epoch
    w = new(0);
    w.opcode = OP_GET;
    w.dest = 1;
    w.length = 2;
    w.raddr = t + 1;
    w.laddr = l + 4;
    w.epoch = 1;
    list.push_back(w);
    w = new(0);
    w.opcode = OP_PUT;
    w.dest = 1;
    w.length = 1;
    w.raddr = t + 2;
    w.inline_data = 1;
    w.epoch = 1;
    w.data = '{70};
    list.push_back(w);

    // Requests ended by DOWN
    w = new(0);
    w.opcode = OP_PUT;
    w.dest = 1;
    w.length = 1;
    w.raddr = t + 3;
    w.inline_data = 1;
    w.epoch = 2;
    w.data = '{55};
    w.status_seen = ST_PEER_DOWN;
    list.push_back(w);
    w = new(0);
    w.opcode = OP_GET;
    w.dest = 1;
    w.length = 1;
    w.raddr = t;
    w.laddr = l + 6;
    w.epoch = 2;
    w.status_seen = ST_PEER_DOWN;
    list.push_back(w);
    foreach (list[i]) begin
      if (list[i].status_seen == 0) list[i].status_seen = ST_OK;
      list[i].predicted = ST_OK;
    end
    m.resolve(list);
    expect_set(m.images[1], t + 0, one_set(10), "PUT alone");
    expect_set(m.images[1], t + 1, two_set(11, 90), "two PUTs in one epoch");
    expect_set(m.images[1], t + 2, one_set(70), "PUT after a fence");
    expect_set(m.images[1], t + 3, two_set(23, 55), "PUT ended by DOWN");
    expect_set(m.images[0], l + 4, two_set(11, 90), "GET of bytes written before the fence");
    expect_set(m.images[0], l + 5, two_set(91, 70), "GET racing a PUT");
    expect_set(m.images[0], l + 6, one_set(16), "GET ended by DOWN");

    // A GET lands on bytes a PUT of the same epoch reads
    list.delete();
    m.backdoor(1, t, 77);
    w = new(0);
    w.opcode = OP_GET;
    w.dest = 1;
    w.length = 1;
    w.raddr = t;
    w.laddr = l;
    w.epoch = 3;
    list.push_back(w);
    w = new(0);
    w.opcode = OP_PUT;
    w.dest = 1;
    w.length = 1;
    w.raddr = t + 5;
    w.laddr = l;
    w.epoch = 3;
    list.push_back(w);
    foreach (list[i]) begin
      list[i].status_seen = ST_OK;
      list[i].predicted   = ST_OK;
    end
    m.resolve(list);
    expect_set(m.images[0], l, one_set(77), "GET landing");
    expect_set(m.images[1], t + 5, two_set(10, 77), "PUT reading a landing GET");

    // A PUT behind a fence reads what the GET ahead of the fence landed
    list.delete();
    m.backdoor(1, t + 6, 33);
    w = new(0);
    w.opcode = OP_GET;
    w.dest = 1;
    w.length = 1;
    w.raddr = t + 6;
    w.laddr = l + 7;
    w.epoch = 4;
    list.push_back(w);
    w = new(0);
    w.opcode = OP_PUT;
    w.dest = 1;
    w.length = 1;
    w.raddr = t + 7;
    w.laddr = l + 7;
    w.epoch = 5;
    list.push_back(w);
    foreach (list[i]) begin
      list[i].status_seen = ST_OK;
      list[i].predicted   = ST_OK;
    end
    m.resolve(list);
    expect_set(m.images[1], t + 7, one_set(33), "PUT reads what a GET before the fence landed");

    // The image check passes on a right memory and fails on a wrong one
    memories_local[1].write_byte(t + 1, 90);
    memories_local[1].write_byte(t + 2, 70);
    memories_local[1].write_byte(t + 3, 23);
    memories_local[1].write_byte(t + 5, 77);
    memories_local[0].write_byte(l, 77);
    memories_local[0].write_byte(l + 7, 33);
    memories_local[1].write_byte(t + 7, 33);
    memories_local[0].write_byte(l + 4, 11);
    memories_local[0].write_byte(l + 5, 70);
    memories_local[1].write_byte(t, 77);
    void'(m.check_memories(2, "self image right"));
    m.check_node.push_back(1);
    m.check_addr.push_back(t + 2);
    memories_local[1].write_byte(t + 2, 71);
    expect_failures   = 1;
    failures_provoked = 0;
    void'(m.check_memories(2, "self image wrong"));
    expect_failures = 0;
    check(failures_provoked == 1, "a wrong byte fails the image check");
  endtask

  //--------------------------------------------------------------------------
  // Memory model against a shadow copy
  //--------------------------------------------------------------------------
  task automatic self_memory();
    sparse_mem shadow = new(0);
    int order[$];
    int ids[$];
    longint unsigned addrs[$];
    int lens[$];
    longint unsigned issued_at[$];
    int returned = 0, bursts = 24, out_of_order = 0;
    bit ok = 1;

    // Write bursts with random strobes
    for (int k = 0; k < 16; k++) begin
      longint unsigned addr = LOCAL_BASE + 64 * $urandom_range(200);
      int len = $urandom_range(7);
      if ((addr % 4096) + (len + 1) * 64 > 4096) len = 0;
      @(posedge clk);
      awid <= 10'(k % 4);
      awaddr <= addr;
      awlen <= 8'(len);
      awsize <= 6;
      awburst <= 1;
      awvalid <= 1;
      `WAIT_READY(awready)
      awvalid <= 0;
      // Hold wvalid across the beats and drop it once after the burst. Verilator commits two
      // nonblocking writes of one signal in the same step in source order, not run order.
      for (int beat = 0; beat <= len; beat++) begin
        bit [511:0] data;
        bit [ 63:0] strb;
        for (int i = 0; i < 16; i++) data[i*32+:32] = $urandom;
        strb = {$urandom, $urandom};
        shadow.write_line((addr >> 6) + beat, data, strb, 0, 0);
        wdata  <= data;
        wstrb  <= strb;
        wlast  <= (beat == len);
        wvalid <= 1;
        `WAIT_READY(wready)
      end
      wvalid <= 0;
    end
    bready <= 1;
    repeat (600) @(posedge clk);
    foreach (shadow.lines[line])
      check(memories[0].read_line(line) == shadow.lines[line], $sformatf(
            "written line %h: %h, shadow %h",
            line * 64,
            memories[0].read_line(
                line
            ),
            shadow.lines[line]
            ));

    // Reads of several IDs come back in order per ID
    fork
      begin
        for (int k = 0; k < bursts; k++) begin
          longint unsigned addr = LOCAL_BASE + 64 * $urandom_range(200);
          int len = $urandom_range(3);
          if ((addr % 4096) + (len + 1) * 64 > 4096) len = 0;
          ids.push_back(k % 5);
          addrs.push_back(addr);
          lens.push_back(len);
          @(posedge clk);
          arid <= 10'(k % 5);
          araddr <= addr;
          arlen <= 8'(len);
          arsize <= 6;
          arburst <= 1;
          arvalid <= 1;
          `WAIT_READY(arready)
          issued_at.push_back(net.cycle);
          arvalid <= 0;
        end
      end
      begin
        int beat = 0;
        int current = -1;
        rready <= 1;
        while (returned < bursts) begin
          @(negedge clk);
          if (rvalid && rready) begin
            if (beat == 0) begin
              current = -1;
              foreach (ids[k]) if (current < 0 && ids[k] == rid && !(k inside {order})) current = k;
              order.push_back(current);
              check(net.cycle - issued_at[current] + 2 >= mem_latency[0], $sformatf(
                    "read %0d returned after the latency", current));
            end
            if (rdata != shadow.read_line((addrs[current] >> 6) + beat)) ok = 0;
            if (rlast != (beat == lens[current])) ok = 0;
            beat++;
            if (rlast) begin
              beat = 0;
              returned++;
            end
          end
        end
      end
    join
    check(ok, "read data and RLAST match the shadow");
    for (int i = 1; i < order.size(); i++) if (order[i] < order[i-1]) out_of_order++;
    $display("[%0t] memory self-test: read order %p", $time, order);
    check(out_of_order > 0, "reads of different IDs returned out of order");
  endtask

  //--------------------------------------------------------------------------
  // MAC pacing, switch routing, header checker and capture
  //--------------------------------------------------------------------------
  task automatic self_mac_switch(string capture_dir, bit capture_check);
    frame sent[$];
    byte unsigned none[];
    byte unsigned filler[];
    longint unsigned start, stop;
    longint unsigned bytes = 0;
    real rate;
    net.nodes = 2;
    for (int n = 0; n < 2; n++) begin
      net.own_mac[n] = node_mac(n);
      net.own_ip[n] = node_ip(n);
      net.peer_state[n][1-n] = PEER_UP;
      net.peer_epoch[n][1-n] = 1;
      net.lenient[n][1-n] = 1;
    end
    sink_ready_pct = 80;

    // Back-to-back REQ frames of PUT records
    for (int k = 0; k < 40; k++) begin
      byte unsigned records[];
      int count = 1 + $urandom_range(2);
      int offset = 0;
      for (int r = 0; r < count; r++) begin
        int length = 1 + $urandom_range(1500);
        int padded = round16(length);
        records = new[offset + 16 + padded] (records);
        for (int i = 0; i < 16 + padded; i++) records[offset+i] = 0;
        records[offset]   = 8'(OP_PUT << 4) | 8'((length - 1) >> 8);
        records[offset+1] = 8'(length - 1);
        for (int i = 0; i < length; i++) records[offset+16+i] = 8'($urandom);
        offset += 16 + padded;
      end
      sent.push_back(build_frame(0, 1, FT_REQ, 1, k, 0, count, records));
    end
    start = net.cycle;
    foreach (sent[k]) begin
      send_frame(sent[k]);
      bytes += sent[k].b.size() + 20;
    end
    stop = net.cycle;
    rate = real'(bytes) * 8.0 / (real'(stop - start) * 1.739);
    $display("[%0t] MAC self-test: %0d bytes on the wire in %0d cycles, %0.1f Gb/s", $time, bytes,
             stop - start, rate);
    check(rate > 190.0 && rate < 205.0, $sformatf("TX pacing near 200 Gb/s (%0.1f)", rate));
    repeat (2000) @(posedge clk);
    check(received.size() == sent.size(), $sformatf(
          "%0d of %0d frames crossed the switch", received.size(), sent.size()));
    foreach (received[k])
      if (k < sent.size()) check(received[k].b == sent[k].b, $sformatf("frame %0d intact", k));
    check(net.tx_frames[0][FT_REQ] == sent.size(), "the wire monitor saw every REQ");

    // A REQ sent again while nothing was lost is flagged
    expect_failures   = 1;
    failures_provoked = 0;
    send_frame(sent[5]);
    repeat (2) @(posedge clk);
    expect_failures = 0;
    check(failures_provoked == 1 && net.lossless_resends == 1, $sformatf(
          "a REQ sent twice with nothing lost is flagged (%0d)", failures_provoked));

    // Copies with new ACK fields pass, and one with another RADDR fails
    begin
      frame acked = sent[6].copy();
      frame moved = sent[7].copy();
      acked.b[43] = 1;
      acked.b[53] = 8'h07;
      acked.b[61] = 8'h01;
      moved.b[79] ^= 8'h40;
      expect_failures   = 1;
      failures_provoked = 0;
      send_frame(acked);
      send_frame(moved);
      repeat (2) @(posedge clk);
      expect_failures = 0;
      check(failures_provoked == 3 && net.copies_compared == 3, $sformatf(
            "a copy is compared without its ACK fields (%0d failures, %0d copies)",
            failures_provoked,
            net.copies_compared
            ));
    end
    repeat (200) @(posedge clk);

    // Duplicate option
    received.delete();
    net.duplicate_mask[0] = 1 << FT_ACK;
    send_frame(build_frame(0, 1, FT_ACK, 1, 0, 0, 0, none));
    repeat (2) @(posedge clk);
    net.duplicate_mask[0] = 0;
    repeat (200) @(posedge clk);
    check(received.size() == 2, $sformatf("a duplicated ACK arrives twice (%0d)", received.size()));

    // Decode the clean capture, then capture the bad frames apart
    net.close_captures();
    if (capture_check) begin
      int rc = $system(
          $sformatf("sh ${MR_ROOT}/dv/pcap_check.sh %s/self_check_node0.pcap", capture_dir)
      );
      check(rc == 0, $sformatf("clean capture decodes (exit %0d)", rc));
    end
    net.test_name = "self_check_bad";
    net.open_captures(capture_dir);

    // The header check catches a bad checksum and a wrong epoch
    expect_failures   = 1;
    failures_provoked = 0;
    begin
      frame bad = build_frame(0, 1, FT_ACK, 1, 0, 0, 0, none);
      bad.b[25] ^= 8'h01;
      send_frame(bad);
      bad = build_frame(0, 1, FT_ACK, 3, 0, 0, 0, none);
      send_frame(bad);
      repeat (2) @(posedge clk);
    end
    expect_failures = 0;
    check(failures_provoked == 2, $sformatf(
          "header checker flags both bad frames (%0d)", failures_provoked));

    // A frame cut by reset never reaches the switch. Let the bad frames arrive first, because
    // the RX pacing can hold the second one past a short wait.
    repeat (200) @(posedge clk);
    received.delete();
    filler = new[256];
    foreach (filler[i]) filler[i] = 0;
    send_frame(build_frame(0, 1, FT_REQ, 1, 40, 0, 1, filler), 2);
    repeat (4) @(posedge clk);
    rst[0] <= 0;
    repeat (300) @(posedge clk);
    check(net.cut_frames[0] == 1 && received.size() == 0, $sformatf(
          "a frame cut by reset is dropped (%0d cut, %0d received)",
          net.cut_frames[0],
          received.size()
          ));
  endtask

  //--------------------------------------------------------------------------
  // Buffer ownership and the payload of a copy
  //--------------------------------------------------------------------------
  task automatic self_buffers();
    wqe put = new(0);
    wqe other = new(0);
    longint unsigned line;
    put.opcode = OP_PUT;
    put.laddr = LOCAL_BASE + 64'h1010;
    put.length = 100;
    put.buffer_lines = '{SQ_BASE >> 6, put.laddr >> 6, (put.laddr >> 6) + 1};
    other.opcode = OP_GET;
    other.buffer_lines = '{(SQ_BASE >> 6) + 1, (put.laddr >> 6) + 1};
    line = put.laddr >> 6;
    net.node_mem[0] = memories[0];
    net.buffers_reset(0);

    // Reads while the WQE is live pass, and a read of its line after its CQE fails
    net.wqe_posted(0, put);
    net.on_read(0, line * 64, 2);
    net.cqe_landed(0);
    net.wqe_posted(0, other);
    net.on_read(0, (line + 1) * 64, 1);
    expect_failures   = 1;
    failures_provoked = 0;
    net.on_read(0, line * 64, 1);
    net.on_read(0, SQ_BASE, 1);
    expect_failures = 0;
    check(failures_provoked == 2 && net.owned_reads == 2, $sformatf(
          "reads of a ring block and a buffer after their CQE are flagged (%0d)",
          failures_provoked));
    net.cqe_landed(0);
    net.buffers_reset(0);
    net.owned_reads = 0;

    // A payload byte of a copy may change only where its source line was written
    put.posted_mark = sparse_mem::changes;
    check(!net.payload_may_change(0, put, OP_PUT, 5), "an unchanged source byte must match");
    memories[0].write_byte(put.laddr + 70, 8'h5A);
    check(net.payload_may_change(0, put, OP_PUT, 70) && !net.payload_may_change(0, put, OP_PUT, 5),
          "a byte of a source line written after posting may change, and only there");
    check(!net.payload_may_change(0, put, OP_PUT, 100) &&
              !net.payload_may_change(0, put, OP_PUT, -1), "padding and headers must match");
    put.inline_data = 1;
    check(!net.payload_may_change(0, put, OP_PUT, 70), "inline data must match");
  endtask

  initial begin
    string capture_dir;
    if (!$value$plusargs("CAPTURE_DIR=%s", capture_dir)) begin
      capture_dir = "build/test";
      void'($system({"mkdir -p ", capture_dir}));
    end
    net.test_name = "self_check";
    net.nodes = 2;
    for (int n = 0; n < 2; n++) begin
      memories[n] = new(n);
      mem_latency[n] = 115;
      mem_ready_pct[n] = 70;
      mem_ar_ready_pct[n] = 100;
      mem_valid_pct[n] = 80;
      mac_tx_ready_pct[n] = 100;
      mac_rx_valid_pct[n] = 100;
    end
    awvalid = 0;
    wvalid = 0;
    arvalid = 0;
    bready = 0;
    rready = 0;
    tx_tvalid[0] = 0;
    tx_tvalid[1] = 0;
    rx_tready[0] = 0;
    rx_tready[1] = 0;
    rst = 2'b11;
    net.open_captures(capture_dir);
    repeat (4) @(posedge clk);
    rst <= 2'b00;
    repeat (4) @(posedge clk);

    $display("[%0t] self_check: validation cases", $time);
    self_validation();
    $display("[%0t] self_check: reference model cases", $time);
    self_resolve();
    $display("[%0t] self_check: memory model", $time);
    self_memory();
    $display("[%0t] self_check: buffer ownership", $time);
    self_buffers();
    $display("[%0t] self_check: MAC and switch", $time);
    self_mac_switch(capture_dir, $test$plusargs("CAPTURE_CHECK"));

    // The capture with a bad checksum must fail to decode cleanly
    net.close_captures();
    if ($test$plusargs("CAPTURE_CHECK")) begin
      automatic
      int
      rc = $system(
          $sformatf("sh ${MR_ROOT}/dv/pcap_check.sh %s/self_check_bad_node0.pcap", capture_dir)
      );
      check(rc == 1, $sformatf("capture with a bad checksum is refused (exit %0d)", rc));
    end
    $display("[%0t] %0d checks, %0d failed", $time, checks_run, errors_seen);
    if (errors_seen == 0 && checks_run > 0) $display("TEST PASSED");
    else $error("self_check failed");
    $finish;
  end

  initial begin
    repeat (400000) @(posedge clk);
    $fatal(1, "watchdog: self_check ran past 400000 cycles");
  end
endmodule
