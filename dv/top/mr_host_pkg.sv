// Host software model of one engine
package mr_host_pkg;
  import mr_tb_pkg::*;

  localparam int ACCESS_TIMEOUT = 20000;

  class host;
    int node;
    virtual mr_node_if vif;
    sparse_mem mem;
    ref_model model;
    semaphore lock;

    // Shadows of what software wrote
    int mtu;
    int peer_state[NUM_PEERS];
    int peer_epoch[NUM_PEERS];
    int sq_log2;
    int cq_log2;
    key_window_t keys[NUM_KEYS];

    // Ring bookkeeping, free-running counts
    int sq_tail;
    int sq_head_seen;
    int cq_count;
    int cq_head_written;
    int epoch;
    wqe posted[$];
    wqe finished[$];
    bit doorbell_due;

    // Knobs
    int cq_poll_gap;
    int cq_head_delay;
    int ready_delay_pct;
    bit cq_stop;
    bit cq_running;

    function new(int node, virtual mr_node_if vif, sparse_mem mem, ref_model model);
      this.node = node;
      this.vif = vif;
      this.mem = mem;
      this.model = model;
      lock = new(1);
      mtu = 4096;
      cq_poll_gap = 16;
      cq_head_delay = 0;
      ready_delay_pct = 0;
      sq_log2 = RING_LOG2;
      cq_log2 = RING_LOG2;
    endfunction

    function void idle_signals();
      vif.drive_awvalid(0);
      vif.drive_wvalid(0);
      vif.drive_bready(0);
      vif.drive_arvalid(0);
      vif.drive_rready(0);
      vif.drive_awaddr(0);
      vif.drive_wdata(0);
      vif.drive_wstrb(0);
      vif.drive_araddr(0);
    endfunction

    task cycles(int count);
      repeat (count) @(posedge vif.clk);
    endtask

    //------------------------------------------------------------------------
    // AXI4-Lite accesses
    //------------------------------------------------------------------------
    task write_reg(int addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      lock.get();
      raw_write(addr, data, strb);
      lock.put();
    endtask

    // Drive one write starting at the next edge; the caller holds the lock. Handshakes are
    // sampled at the falling edge, which keeps the driver free of races with the design.
    task raw_write(int addr, bit [31:0] data, bit [3:0] strb);
      bit aw_done = 0, w_done = 0;
      int waited = 0;
      @(posedge vif.clk);
      vif.drive_awaddr(16'(addr));
      vif.drive_awvalid(1);
      vif.drive_wdata(data);
      vif.drive_wstrb(strb);
      vif.drive_wvalid(1);
      while (!(aw_done && w_done)) begin
        bit aw_now, w_now;
        @(negedge vif.clk);
        aw_now = vif.awvalid && vif.awready;
        w_now  = vif.wvalid && vif.wready;
        @(posedge vif.clk);
        if (aw_now) begin
          aw_done = 1;
          vif.drive_awvalid(0);
        end
        if (w_now) begin
          w_done = 1;
          vif.drive_wvalid(0);
          if (addr == REG_CQ_HEAD) net.cq_head_seen[node] = int'(data[15:0]);
        end
        if (++waited > ACCESS_TIMEOUT) $fatal(1, "node %0d write %h not accepted", node, addr);
      end
      waited = 0;
      vif.drive_bready($urandom_range(99) >= ready_delay_pct);
      do begin
        bit b_now;
        bit [1:0] response;
        @(negedge vif.clk);
        b_now = vif.bvalid && vif.bready;
        response = vif.bresp;
        @(posedge vif.clk);
        if (b_now) begin
          check(response == 0, $sformatf("node %0d write %h response OKAY", node, addr));
          break;
        end
        vif.drive_bready($urandom_range(99) >= ready_delay_pct);
        if (++waited > ACCESS_TIMEOUT) $fatal(1, "node %0d write %h has no response", node, addr);
      end while (1);
      vif.drive_bready(0);
    endtask

    task read_reg(int addr, output bit [31:0] data);
      lock.get();
      raw_read(addr, data);
      lock.put();
    endtask

    task raw_read(int addr, output bit [31:0] data);
      int waited = 0;
      bit accepted;
      @(posedge vif.clk);
      vif.drive_araddr(16'(addr));
      vif.drive_arvalid(1);
      do begin
        @(negedge vif.clk);
        accepted = vif.arvalid && vif.arready;
        @(posedge vif.clk);
        if (++waited > ACCESS_TIMEOUT) $fatal(1, "node %0d read %h not accepted", node, addr);
      end while (!accepted);
      vif.drive_arvalid(0);
      waited = 0;
      vif.drive_rready($urandom_range(99) >= ready_delay_pct);
      do begin
        bit r_now;
        bit [1:0] response;
        @(negedge vif.clk);
        r_now = vif.rvalid && vif.rready;
        data = vif.rdata;
        response = vif.rresp;
        @(posedge vif.clk);
        if (r_now) begin
          check(response == 0, $sformatf("node %0d read %h response OKAY", node, addr));
          break;
        end
        vif.drive_rready($urandom_range(99) >= ready_delay_pct);
        if (++waited > ACCESS_TIMEOUT) $fatal(1, "node %0d read %h has no data", node, addr);
      end while (1);
      vif.drive_rready(0);
    endtask

    task expect_reg(int addr, bit [31:0] expected, bit [31:0] mask = 32'hFFFF_FFFF,
                    string what = "");
      bit [31:0] value;
      read_reg(addr, value);
      check((value & mask) == (expected & mask), $sformatf(
            "node %0d register %h %s reads %h, expected %h (mask %h)",
            node,
            addr,
            what,
            value,
            expected,
            mask
            ));
    endtask

    //------------------------------------------------------------------------
    // Configuration
    //------------------------------------------------------------------------
    task configure(int node_mtu = 4096, int hold = 64);
      bit [47:0] mac = node_mac(node);
      mtu = node_mtu;
      write_reg(REG_NODE_ID, node);
      write_reg(REG_MAC_LO, mac[31:0]);
      write_reg(REG_MAC_HI, 32'(mac[47:32]));
      write_reg(REG_IP_ADDR, node_ip(node));
      write_reg(REG_UDP_PORT, 4791);
      write_reg(REG_MTU, node_mtu);
      write_reg(REG_HOLD, hold);
      net.own_mac[node]  = mac;
      net.own_ip[node]   = node_ip(node);
      net.own_port[node] = 4791;
      net.own_mtu[node]  = node_mtu;
      write_key(0, LOCAL_BASE, LOCAL_WINDOW_BYTES, LOCAL_KEY >> 4,
                ACC_LOCAL_READ | ACC_LOCAL_WRITE);
      for (int r = 0; r < REMOTE_WINDOWS; r++)
        write_key(REMOTE_FIRST_WINDOW + r, remote_window_base(r), REMOTE_WINDOW_BYTES, REMOTE_TAG,
                  REMOTE_RIGHTS);
      engine_keys_known[node] = 1;
    endtask

    // Program a key window, the access word with its valid bit last
    task write_key(int window, bit [63:0] base, bit [31:0] length, int tag, int rights,
                   bit valid = 1);
      engine_keys[node][window].valid = 0;
      write_reg(REG_KEYS + 32 * window + 12, 0);
      write_reg(REG_KEYS + 32 * window, base[31:0]);
      write_reg(REG_KEYS + 32 * window + 4, base[63:32]);
      write_reg(REG_KEYS + 32 * window + 8, length);
      write_reg(REG_KEYS + 32 * window + 12,
                (32'(valid) << 31) | (32'(rights & 'h1F) << 16) | 32'(tag & 'hFFF));
      keys[window] = '{valid, tag & 'hFFF, rights & 'h1F, base, length};
      engine_keys[node][window] = keys[window];
    endtask

    task set_mtu(int value);
      write_reg(REG_MTU, value);
      mtu = value;
      net.own_mtu[node] = value;
    endtask

    task write_peer(int dest, int state, int peer_epoch_value);
      bit [47:0] mac = node_mac(dest);
      write_reg(REG_PEERS + 16 * dest + 4, mac[31:0]);
      write_reg(REG_PEERS + 16 * dest + 8, 32'(mac[47:32]));
      write_reg(REG_PEERS + 16 * dest + 12, node_ip(dest));
      write_reg(REG_PEERS + 16 * dest, 32'(state) | (32'(peer_epoch_value) << 8));
      if (state == PEER_DOWN && peer_state[dest] == PEER_UP) begin
        peer_state[dest] = PEER_DOWN;
        net.peer_state[node][dest] = PEER_DOWN;
        net.peer_down(node, dest);
      end else if (state == PEER_UP && peer_state[dest] == PEER_DISABLED) begin
        peer_state[dest] = PEER_UP;
        peer_epoch[dest] = peer_epoch_value;
        net.peer_up(node, dest, peer_epoch_value);
        net.lenient[node][dest] = 0;
      end
    endtask

    // Poll STATE until the peer reaches the state asked for
    task wait_peer(int dest, int state, int peer_epoch_value, int limit = 200000);
      bit [31:0] value;
      int polls = 0;
      do begin
        read_reg(REG_PEERS + 16 * dest, value);
        if (value[1:0] == state && (state != PEER_UP || value[15:8] == peer_epoch_value)) break;
        cycles(32);
        polls += 33;
      end while (polls < limit);
      check(value[1:0] == state && (state != PEER_UP || value[15:8] == peer_epoch_value), $sformatf(
            "node %0d peer %0d reached state %0d epoch %0d (reads %h)",
            node,
            dest,
            state,
            peer_epoch_value,
            value
            ));
      if (state == PEER_UP) begin
        peer_state[dest] = PEER_UP;
        peer_epoch[dest] = peer_epoch_value;
        net.peer_up(node, dest, peer_epoch_value);
        net.lenient[node][dest] = 0;
      end else peer_state[dest] = state;
      net.peer_state[node][dest] = peer_state[dest];
    endtask

    // Rings at the bench's fixed bases, pointers reset by the size writes
    task setup_rings(int sq_size_log2, int cq_size_log2);
      sq_log2 = sq_size_log2;
      cq_log2 = cq_size_log2;
      write_reg(REG_CTRL, 0);
      for (int i = 0; i < 16 * (1 << cq_log2); i++) mem.write_byte(CQ_BASE + i, 0);
      write_reg(REG_SQ_BASE_LO, SQ_BASE[31:0]);
      write_reg(REG_SQ_BASE_HI, SQ_BASE[63:32]);
      write_reg(REG_SQ_SIZE, sq_log2);
      write_reg(REG_CQ_BASE_LO, CQ_BASE[31:0]);
      write_reg(REG_CQ_BASE_HI, CQ_BASE[63:32]);
      net.cq_log2[node] = cq_log2;
      net.cqe_written[node] = 0;
      net.cq_head_seen[node] = 0;
      net.buffers_reset(node);
      write_reg(REG_CQ_SIZE, cq_log2);
      sq_tail = 0;
      sq_head_seen = 0;
      cq_count = 0;
      cq_head_written = 0;
      posted.delete();
      finished.delete();
      write_reg(REG_CTRL, 1);
    endtask

    //------------------------------------------------------------------------
    // Submission
    //------------------------------------------------------------------------
    function void prepare(wqe w);
      int up = (w.dest < NUM_PEERS) ? (peer_state[w.dest] == PEER_UP) : 0;
      w.node = node;
      w.predicted = validate_wqe(w, up, mtu, w.occupied);
      if (w.predicted == ST_OK) w.predicted = lkey_status(w, keys);
      if (!w.rkey_chosen) w.rkey = remote_key(w.raddr);

      // A record refused at the peer is sent until the retry limit takes the peer DOWN
      w.remote_refused = w.sends() && w.dest < MAX_NODES && engine_keys_known[w.dest] &&
          !rkey_passes(w.opcode, w.rkey, w.raddr, w.length, engine_keys[w.dest]);
      if (w.fence) epoch++;
      w.epoch = epoch;
      w.allowed.delete();
      w.allowed.push_back(w.remote_refused ? ST_RETRY_EXCEEDED : w.predicted);
    endfunction

    task post(wqe w);
      byte unsigned blocks[];
      int size = 1 << sq_log2;
      int waited = 0;
      prepare(w);
      while (((sq_tail - sq_head_seen) & 16'hFFFF) + w.occupied > size) begin
        bit [31:0] head;
        if (doorbell_due) doorbell();
        read_reg(REG_SQ_HEAD, head);
        sq_head_seen = int'(head[15:0]);
        if (++waited > 100000) $fatal(1, "node %0d submission ring never drains", node);
        cycles(8);
      end
      w.slot = sq_tail % size;
      w.encode(blocks);
      foreach (blocks[i]) mem.write_byte(SQ_BASE + ((w.slot * 32 + i) % (size * 32)), blocks[i]);
      sq_tail  = (sq_tail + w.occupied) & 16'hFFFF;
      w.t_post = net.cycle;
      w.posted_mark = sparse_mem::changes;
      note_buffers(w, size);
      if (net.verbose)
        $display(
            "[%0d] post %s epoch %0d status %h", net.cycle, w.describe(), w.epoch, w.predicted
        );
      posted.push_back(w);
      if (w.sends()) net.expect_request(w);
      doorbell_due = 1;
    endtask

    // The ring blocks of a WQE and the LADDR buffer of a PUT from memory or a GET, by line
    function void note_buffers(wqe w, int size);
      w.buffer_lines.delete();
      for (int b = 0; b < w.occupied; b++)
      w.buffer_lines.push_back((SQ_BASE + 32 * ((w.slot + b) % size)) >> 6);
      if (((w.opcode == OP_PUT && !w.inline_data) || w.opcode == OP_GET) && w.length >= 1) begin
        int bytes = w.length > 4096 ? 4096 : w.length;
        int count = (int'(w.laddr[5:0]) + bytes + 63) / 64;
        for (int k = 0; k < count; k++)
        w.buffer_lines.push_back(((w.laddr >> 6) + longint'(k)) & 64'h03FF_FFFF_FFFF_FFFF);
      end
      net.wqe_posted(node, w);
    endfunction

    task doorbell();
      doorbell_due = 0;
      write_reg(REG_SQ_TAIL, sq_tail);
    endtask

    //------------------------------------------------------------------------
    // Completions, read in slot order and checked against the model
    //------------------------------------------------------------------------
    task check_cqe(int index);
      wqe w;
      longint unsigned base;
      bit [127:0] entry;
      int size = 1 << cq_log2;
      int phase = ((index / size) % 2 == 0);
      base = CQ_BASE + 16 * (index % size);
      for (int i = 0; i < 16; i++) entry[i*8+:8] = mem.read_byte(base + i);
      if (index >= posted.size()) begin
        check(0, $sformatf("node %0d CQE %0d has no WQE (%h)", node, index, entry));
        return;
      end
      w = posted[index];
      w.status_seen = entry[95:88];
      w.done = 1;
      w.t_cqe = net.cycle;
      if (w.atomic() && w.status_seen == ST_OK) begin
        w.result_seen = entry[63:0];
        if (w.result_known)
          check(entry[63:0] == w.result_expected, $sformatf(
                "node %0d CQE %0d result %h, expected %h for %s",
                node,
                index,
                entry[63:0],
                w.result_expected,
                w.describe()
                ));
        if (w.result_wire_seen)
          check(entry[63:0] == w.result_wire, $sformatf(
                "node %0d CQE %0d result %h, the RESP carried %h",
                node,
                index,
                entry[63:0],
                w.result_wire
                ));
      end else check(entry[63:0] == 0, $sformatf("node %0d CQE %0d result is 0", node, index));
      check(entry[79:64] == w.slot, $sformatf(
            "node %0d CQE %0d slot %0d, expected %0d", node, index, entry[79:64], w.slot));
      check(entry[83:80] == (w.opcode & 4'hF), $sformatf(
            "node %0d CQE %0d opcode %0d, expected %0d", node, index, entry[83:80], w.opcode & 4'hF
            ));
      check(w.allowed.size() == 0 || list_has_int(w.allowed, w.status_seen), $sformatf(
            "node %0d CQE %0d status %h, expected %p for %s",
            node,
            index,
            w.status_seen,
            w.allowed,
            w.describe()
            ));
      check(entry[96] == phase && entry[127:97] == 0, $sformatf(
            "node %0d CQE %0d phase word %h, expected phase %0d", node, index, entry[127:96], phase
            ));
      if (w.sends() && w.given_up()) net.resolve_wqe(node, w);
      if (w.status_seen == ST_RETRY_EXCEEDED) peer_sessions.given_up(node, w.dest);
      finished.push_back(w);
    endtask

    function bit list_has_int(int list[$], int value);
      foreach (list[i]) if (list[i] == value) return 1;
      return 0;
    endfunction

    task cq_service();
      bit [31:0] tail;
      int size;
      cq_running = 1;
      cq_stop = 0;
      while (!cq_stop) begin
        int moved = 0;
        size = 1 << cq_log2;
        read_reg(REG_CQ_TAIL, tail);
        check(((tail[15:0] - cq_count) & 16'hFFFF) <= size, $sformatf(
              "node %0d CQ_TAIL %0d within a ring of CQ_HEAD %0d", node, tail[15:0], cq_count));
        while ((cq_count & 16'hFFFF) != tail[15:0] && ((tail[15:0] - cq_count) & 16'hFFFF) <= size) begin
          check_cqe(cq_count);
          cq_count++;
          moved++;
        end
        if (moved > 0) begin
          if (cq_head_delay > 0) cycles($urandom_range(cq_head_delay));
          write_reg(REG_CQ_HEAD, cq_count & 16'hFFFF);
          cq_head_written = cq_count;
        end
        cycles(cq_poll_gap);
      end
      cq_running = 0;
    endtask

    task stop_service();
      cq_stop = 1;
      while (cq_running) cycles(1);
    endtask

    // Wait until every posted WQE has its CQE
    task wait_done(int limit, string label);
      longint unsigned start = net.cycle;
      if (doorbell_due) doorbell();
      while (cq_count < posted.size() && net.cycle - start < limit) cycles(16);
      check(cq_count >= posted.size(), $sformatf(
            "%s: node %0d has %0d of %0d CQEs after %0d cycles",
            label,
            node,
            cq_count,
            posted.size(),
            net.cycle - start
            ));
      if (cq_count < posted.size())
        for (int i = cq_count; i < posted.size() && i < cq_count + 4; i++)
          $display("  waiting: %s", posted[i].describe());
    endtask

    // Check the ring pointers and idle flag once everything completed
    task check_idle(string label);
      bit [31:0] value;
      int polls = 0;
      do begin
        read_reg(REG_STATUS, value);
        if (value[0]) break;
        cycles(32);
      end while (
      ++polls
      < 200);
      check(value[0] == 1, $sformatf("%s: node %0d STATUS.IDLE", label, node));
      expect_reg(REG_SQ_HEAD, sq_tail, 32'hFFFF, "SQ_HEAD");
      expect_reg(REG_CQ_TAIL, cq_count & 16'hFFFF, 32'hFFFF, "CQ_TAIL");
    endtask

    // Hand the finished WQEs to the reference model
    function void resolve();
      model.resolve(finished);
      finished.delete();
    endfunction

    //------------------------------------------------------------------------
    // Counters
    //------------------------------------------------------------------------
    task read_counters(output int values[NUM_COUNTERS]);
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        bit [31:0] value;
        read_reg(REG_COUNTERS + 4 * i, value);
        values[i] = value;
      end
    endtask

    // Clear counters 0 to 29, noting the memory errors that MEM_ERRORS restarts from
    task clear_counters();
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        write_reg(REG_COUNTERS + 4 * i, 0);
        if (i == CNT_MEM_ERRORS) mem_errors_base[node] = mem_errors[node];
      end
    endtask

    // Counters from index 30 that the bench checks, each byte counter by its low word
    task clear_frame_counters();
      foreach (FRAME_COUNTERS[i])
      if (FRAME_COUNTERS[i] < CNT_TX_REQ_BYTES || FRAME_COUNTERS[i] % 2 == 0)
        write_reg(REG_COUNTERS + 4 * FRAME_COUNTERS[i], 0);
    endtask
  endclass
endpackage
