// Register file testbench
`timescale 1ns / 1ps

module tb_regs;

  localparam int NUM_PORTS = 1;
  localparam int NUM_PEERS = 32;
  localparam int SLOT_W = 10;
  localparam int WATCHDOG_CYCLES = 200_000;

  // Peer states
  localparam int DISABLED = 0;
  localparam int UP = 1;
  localparam int DOWN = 2;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // AXI4-Lite
  logic [15:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [15:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

  // Side ports
  logic cfg_enable;
  logic [7:0] cfg_node_id;
  logic [47:0] cfg_mac;
  logic [31:0] cfg_ip;
  logic [15:0] cfg_udp_port;
  logic [12:0] cfg_mtu;
  logic [15:0] cfg_hold;
  logic [15:0] cfg_drr_quantum;
  logic [23:0] cfg_rto;
  logic [23:0] cfg_probe;
  logic [3:0] cfg_retry_limit;
  logic [8:0] cfg_credit_max;
  logic [15:0] cfg_credit_period;
  logic [15:0] cfg_rx_throttle;
  logic [15:0] cfg_irq_count;
  logic [15:0] cfg_irq_time;
  logic [63:0] cfg_sq_base;
  logic [3:0] cfg_sq_size_log2;
  logic [63:0] cfg_cq_base;
  logic [3:0] cfg_cq_size_log2;
  logic [15:0] sq_tail;
  logic [15:0] cq_head;
  logic sq_ring_reset;
  logic cq_ring_reset;
  logic [15:0] sq_head = 16'h1234;
  logic [15:0] cq_tail = 16'h4321;
  logic engine_idle = 1'b1;
  logic irq_event = 1'b0;
  logic irq;
  logic [63:0] cnt_inc = '0;
  logic [1:0] cnt_mem_errors = '0;
  logic [6*13-1:0] cnt_bytes = '0;
  logic [NUM_PEERS-1:0] peer_up;
  logic [2*NUM_PEERS-1:0] peer_state;
  logic [8*NUM_PEERS-1:0] peer_epoch;
  logic peer_open_valid;
  logic [7:0] peer_open_index;
  logic peer_down_valid;
  logic [7:0] peer_down_index;
  logic hw_down_valid = 1'b0;
  logic [7:0] hw_down_index = '0;
  logic [NUM_PEERS-1:0] peer_busy = '0;
  logic [7:0] peer_addr_index = '0;
  logic [47:0] peer_addr_mac;
  logic [31:0] peer_addr_ip;
  logic [15:0] key_valid;
  logic [16*12-1:0] key_tag;
  logic [16*5-1:0] key_rights;
  logic [16*64-1:0] key_base;
  logic [16*32-1:0] key_length;

  mr_regs #(
      .NUM_PORTS(NUM_PORTS),
      .DATA_W(512),
      .NUM_PEERS(NUM_PEERS),
      .SLOT_W(SLOT_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_axil_awaddr(awaddr),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_bresp(bresp),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_araddr(araddr),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .cfg_enable(cfg_enable),
      .cfg_node_id(cfg_node_id),
      .cfg_mac(cfg_mac),
      .cfg_ip(cfg_ip),
      .cfg_udp_port(cfg_udp_port),
      .cfg_mtu(cfg_mtu),
      .cfg_hold(cfg_hold),
      .cfg_drr_quantum(cfg_drr_quantum),
      .cfg_rto(cfg_rto),
      .cfg_probe(cfg_probe),
      .cfg_retry_limit(cfg_retry_limit),
      .cfg_credit_max(cfg_credit_max),
      .cfg_credit_period(cfg_credit_period),
      .cfg_rx_throttle(cfg_rx_throttle),
      .cfg_irq_count(cfg_irq_count),
      .cfg_irq_time(cfg_irq_time),
      .cfg_sq_base(cfg_sq_base),
      .cfg_sq_size_log2(cfg_sq_size_log2),
      .cfg_cq_base(cfg_cq_base),
      .cfg_cq_size_log2(cfg_cq_size_log2),
      .sq_tail(sq_tail),
      .cq_head(cq_head),
      .sq_ring_reset(sq_ring_reset),
      .cq_ring_reset(cq_ring_reset),
      .sq_head(sq_head),
      .cq_tail(cq_tail),
      .engine_idle(engine_idle),
      .irq_event(irq_event),
      .irq(irq),
      .cnt_inc(cnt_inc),
      .cnt_mem_errors(cnt_mem_errors),
      .cnt_bytes(cnt_bytes),
      .peer_up(peer_up),
      .peer_state(peer_state),
      .peer_epoch(peer_epoch),
      .peer_open_valid(peer_open_valid),
      .peer_open_index(peer_open_index),
      .peer_down_valid(peer_down_valid),
      .peer_down_index(peer_down_index),
      .hw_down_valid(hw_down_valid),
      .hw_down_index(hw_down_index),
      .peer_busy(peer_busy),
      .peer_addr_index(peer_addr_index),
      .peer_addr_mac(peer_addr_mac),
      .peer_addr_ip(peer_addr_ip),
      .key_valid(key_valid),
      .key_tag(key_tag),
      .key_rights(key_rights),
      .key_base(key_base),
      .key_length(key_length)
  );

  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  task automatic expect_eq(string what, longint got, longint want);
    checks++;
    if (got != want) fail($sformatf("%s: got %h, expected %h", what, got, want));
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // Register model: reset value and implemented bits of every plain register
  typedef struct {
    int offset;
    longint reset_value;
    longint rw_mask;
    string name;
  } reg_t;

  reg_t regs_table[$];
  longint model[int];

  initial begin
    regs_table = '{
        '{'h0000, 'h4D520001, 0, "ID"},
        '{'h0004, (NUM_PEERS << 16) | (SLOT_W << 8) | NUM_PORTS, 0, "CAPS"},
        '{'h0008, 0, 'h1, "CTRL"},
        '{'h0010, 0, 'hFF, "NODE_ID"},
        '{'h0014, 0, 'hFFFFFFFF, "MAC_LO"},
        '{'h0018, 0, 'hFFFF, "MAC_HI"},
        '{'h001C, 0, 'hFFFFFFFF, "IP_ADDR"},
        '{'h0020, 4791, 'hFFFF, "UDP_PORT"},
        '{'h0024, 4096, 'h1FFF, "MTU"},
        '{'h0028, 64, 'hFFFF, "HOLD"},
        '{'h002C, 4096, 'hFFFF, "DRR_QUANTUM"},
        '{'h0030, 65536, 'hFFFFFF, "RTO"},
        '{'h0034, 7, 'hF, "RETRY_LIMIT"},
        '{'h0038, 256, 'h1FF, "CREDIT_MAX"},
        '{'h003C, 1024, 'hFFFF, "CREDIT_PERIOD"},
        '{'h0040, 12288, 'hFFFF, "RX_THROTTLE"},
        '{'h0044, 1, 'hFFFF, "IRQ_COUNT"},
        '{'h0048, 0, 'hFFFF, "IRQ_TIME"},
        '{'h004C, 0, 0, "IRQ_STATUS"},
        '{'h0050, 0, 'h1, "IRQ_ENABLE"},
        '{'h0054, 0, 'hFFFFFF, "PROBE"},
        '{'h0060, 0, 'hFFFFF000, "SQ_BASE_LO"},
        '{'h0064, 0, 'hFFFFFFFF, "SQ_BASE_HI"},
        '{'h0068, SLOT_W, 0, "SQ_SIZE"},
        '{'h006C, 0, 'hFFFF, "SQ_TAIL"},
        '{'h0080, 0, 'hFFFFF000, "CQ_BASE_LO"},
        '{'h0084, 0, 'hFFFFFFFF, "CQ_BASE_HI"},
        '{'h0088, SLOT_W, 0, "CQ_SIZE"},
        '{'h008C, 0, 'hFFFF, "CQ_HEAD"}
    };
  end

  // AXI4-Lite master
  task automatic axil_write(input int addr, input longint data, input logic [3:0] strb = 4'hF);
    int skew;
    skew = $urandom_range(2, 0);
    awaddr <= addr[15:0];
    wdata  <= data[31:0];
    wstrb  <= strb;
    if (skew != 1) awvalid <= 1'b1;
    if (skew != 2) wvalid <= 1'b1;
    @(posedge clk);
    awvalid <= 1'b1;
    wvalid  <= 1'b1;
    while (!(awvalid && awready)) @(posedge clk);
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= ($urandom_range(1, 0) == 1);
    @(posedge clk);
    while (!(bvalid && bready)) begin
      bready <= ($urandom_range(2, 0) != 0);
      @(posedge clk);
    end
    bready <= 1'b0;
  endtask

  task automatic axil_read(input int addr, output logic [31:0] data);
    araddr  <= addr[15:0];
    arvalid <= 1'b1;
    @(posedge clk);
    while (!(arvalid && arready)) @(posedge clk);
    arvalid <= 1'b0;
    rready  <= ($urandom_range(1, 0) == 1);
    @(posedge clk);
    while (!(rvalid && rready)) begin
      rready <= ($urandom_range(2, 0) != 0);
      @(posedge clk);
    end
    data = rdata;
    rready <= 1'b0;
  endtask

  task automatic check_read(input string what, input int addr, input longint want);
    logic [31:0] data;
    axil_read(addr, data);
    expect_eq($sformatf("%s (0x%04h)", what, addr), data, want);
  endtask

  // Peer pulse monitor
  int open_q[$];
  int down_q[$];
  int none  [$];

  always @(posedge clk) begin
    if (!rst) begin
      if (peer_open_valid) open_q.push_back(peer_open_index);
      if (peer_down_valid) down_q.push_back(peer_down_index);
    end
  end

  task automatic expect_pulses(input string what, input int opens[$], input int downs[$]);
    repeat (3) @(posedge clk);
    checks++;
    if (open_q != opens || down_q != downs)
      fail($sformatf(
           "%s: open pulses %p down pulses %p, expected %p and %p",
           what,
           open_q,
           down_q,
           opens,
           downs
           ));
    open_q.delete();
    down_q.delete();
  endtask

  function automatic int peer_addr(input int peer, input int word);
    return 'h1000 + 16 * peer + word;
  endfunction

  task automatic check_peer(input int peer, input int state, input int epoch);
    check_read($sformatf("peer %0d state", peer), peer_addr(peer, 0), (epoch << 8) | state);
    expect_eq($sformatf("peer %0d state port", peer), peer_state[2*peer+:2], state);
    expect_eq($sformatf("peer %0d up port", peer), peer_up[peer], state == UP);
    if (state == UP)
      expect_eq($sformatf("peer %0d epoch port", peer), peer_epoch[8*peer+:8], epoch);
  endtask

  // Ring reset pulses
  int sq_reset_pulses = 0;
  int cq_reset_pulses = 0;

  always @(posedge clk) begin
    if (!rst && sq_ring_reset) sq_reset_pulses++;
    if (!rst && cq_ring_reset) cq_reset_pulses++;
  end

  // Counter model: 50 event counters, then six 64-bit byte counters.
  // MEM_ERRORS takes a count of 0 to 2 instead of its event bit.
  localparam int NUM_EVENT = 50;
  localparam int FIRST_BYTE = 50;
  localparam int MEM_ERRORS = 29;
  longint counter_model[NUM_EVENT];
  longint unsigned bytes_model[6];
  bit counting = 1'b0;
  int bytes_max = 5184;
  logic [63:0] extra_inc = '0;
  logic [1:0] extra_mem_errors = '0;

  always @(posedge clk) begin
    if (!rst && counting) begin
      logic [63:0] pulse;
      pulse = {$urandom, $urandom} & {$urandom, $urandom};
      pulse[MEM_ERRORS] = 1'b0;
      cnt_inc <= pulse | extra_inc;
      cnt_mem_errors <= 2'($urandom_range(2));
      for (int c = 0; c < NUM_EVENT; c++)
      if (pulse[c] && counter_model[c] != 'hFFFFFFFF) counter_model[c]++;
      for (int k = 0; k < 6; k++) begin
        int amount;
        amount = ($urandom_range(99) < 50) ? 0 : $urandom_range(bytes_max);
        cnt_bytes[13*k+:13] <= 13'(amount);
        bytes_model[k] += amount;
      end
    end else begin
      cnt_inc <= extra_inc;
      cnt_mem_errors <= extra_mem_errors;
      cnt_bytes <= '0;
    end
  end

  // Follow MEM_ERRORS cycle by cycle, so that a clear in the cycle of an
  // increment is checked to win
  longint mem_errors_model = 0;
  int mem_errors_clear_hits = 0;

  always @(posedge clk) begin
    if (rst) begin
      mem_errors_model = 0;
    end else if (dut.u_counters.clear_valid && dut.u_counters.clear_index == 6'(MEM_ERRORS)) begin
      if (cnt_mem_errors != 2'd0) mem_errors_clear_hits++;
      mem_errors_model = 0;
    end else begin
      mem_errors_model = mem_errors_model + cnt_mem_errors;
      if (mem_errors_model > 'hFFFFFFFF) mem_errors_model = 'hFFFFFFFF;
    end
  end

  // Present one MEM_ERRORS count for a single cycle
  task automatic mem_errors_pulse(input int count);
    extra_mem_errors <= 2'(count);
    @(posedge clk);
    extra_mem_errors <= 2'd0;
    repeat (2) @(posedge clk);
  endtask

  // MEM_ERRORS adds two in a cycle, saturates without wrapping and loses to a clear
  task automatic mem_errors_counter();
    int addr;
    addr = 'h0100 + 4 * MEM_ERRORS;
    $display("counters: MEM_ERRORS counts of two, saturation and clear");
    axil_write(addr, 0);
    check_read("MEM_ERRORS cleared", addr, 0);
    mem_errors_pulse(2);
    mem_errors_pulse(1);
    mem_errors_pulse(2);
    check_read("MEM_ERRORS after counts of 2, 1 and 2", addr, 5);
    $assertoff(0, dut.u_counters.u_counters_chk);
    @(negedge clk);
    dut.u_counters.counter_reg[MEM_ERRORS] = 32'hFFFF_FFFB;
    mem_errors_model = 'hFFFF_FFFB;
    @(posedge clk);
    @(negedge clk);
    $asserton(0, dut.u_counters.u_counters_chk);
    mem_errors_pulse(2);
    check_read("MEM_ERRORS two below saturation", addr, 'hFFFF_FFFD);
    mem_errors_pulse(1);
    check_read("MEM_ERRORS one below saturation", addr, 'hFFFF_FFFE);
    mem_errors_pulse(2);
    check_read("MEM_ERRORS saturated by a count of two", addr, 'hFFFF_FFFF);
    mem_errors_pulse(2);
    check_read("MEM_ERRORS held at saturation", addr, 'hFFFF_FFFF);
    extra_mem_errors <= 2'd2;
    axil_write(addr, 0);
    repeat (3) @(posedge clk);
    extra_mem_errors <= 2'd0;
    repeat (2) @(posedge clk);
    checks++;
    if (mem_errors_clear_hits == 0) fail("no MEM_ERRORS clear met an increment");
    check_read("MEM_ERRORS counted from its clear", addr, mem_errors_model);
    checks++;
    if (mem_errors_model >= 'hFFFF_FFFF || mem_errors_model == 0)
      fail($sformatf("MEM_ERRORS model %0d after the clear", mem_errors_model));
  endtask

  // Byte counters: the low word read captures the high word, carries, and clears
  task automatic byte_counters();
    logic [31:0] low, high;
    longint unsigned start;
    $display("counters: byte counter capture, carry and clear");
    for (int k = 0; k < 6; k++) begin
      int low_index = FIRST_BYTE + 2 * k;
      // Move the low word close to its carry
      $assertoff(0, dut.u_counters.u_counters_chk);
      @(negedge clk);
      dut.u_counters.bytes_low_reg[k] = 32'hFFFF_F000 - 32'($urandom_range(4096));
      dut.u_counters.bytes_high_reg[k] = {$urandom};
      bytes_model[k] = {dut.u_counters.bytes_high_reg[k], dut.u_counters.bytes_low_reg[k]};
      start = bytes_model[k];
      @(posedge clk);
      @(negedge clk);
      $asserton(0, dut.u_counters.u_counters_chk);
      // Count across the carry while the low word is read, then read the high word
      counting = 1'b1;
      fork
        axil_read('h0100 + 4 * low_index, low);
        repeat (20) @(posedge clk);
      join_any
      wait fork;
      counting = 1'b0;
      repeat (3) @(posedge clk);
      axil_read('h0100 + 4 * (low_index + 1), high);
      checks++;
      if ({high, low} > bytes_model[k] || {high, low} < start)
        fail($sformatf("byte counter %0d read %h:%h, counted %h", k, high, low, bytes_model[k]));
      // A quiet read pair gives the exact count across the carry
      check_read("byte counter low, quiet", 'h0100 + 4 * low_index, bytes_model[k] & 'hFFFFFFFF);
      check_read("byte counter high, quiet", 'h0100 + 4 * (low_index + 1), bytes_model[k] >> 32);
      checks++;
      if ((bytes_model[k] >> 32) == (start >> 32)) fail("the low word never carried");
      // A low word read in the cycle a carry is still on its way to the high word
      fork
        axil_read('h0100 + 4 * low_index, low);
        begin
          do @(negedge clk); while (!(arvalid && arready));
          @(negedge clk);
          $assertoff(0, dut.u_counters.u_counters_chk);
          dut.u_counters.bytes_low_reg[k]   = 32'h0000_0010;
          dut.u_counters.bytes_carry_reg[k] = 1'b1;
          dut.u_counters.bytes_high_reg[k]  = 32'h1234_5678;
          @(posedge clk);
          @(negedge clk);
          $asserton(0, dut.u_counters.u_counters_chk);
        end
      join
      expect_eq("low word read beside a carry", low, 'h10);
      check_read("high word captured with the carry", 'h0100 + 4 * (low_index + 1), 'h12345679);
      // A write to either word clears the pair
      axil_write('h0100 + 4 * (low_index + (k % 2)), 'hFFFFFFFF);
      bytes_model[k] = 0;
      check_read("byte counter low cleared", 'h0100 + 4 * low_index, 0);
      check_read("byte counter high cleared", 'h0100 + 4 * (low_index + 1), 0);
    end
  endtask

  // A key word takes effect by the second cycle after its B response, and not
  // before its write is accepted
  task automatic key_timing();
    $display("key table: a word takes effect by the second cycle after B");
    for (int round = 0; round < 32; round++) begin
      int k = $urandom_range(15);
      int word = $urandom_range(3);
      logic [31:0] value = {$urandom};
      logic [31:0] old_value;
      axil_read('h2000 + 32 * k + 4 * word, old_value);
      fork
        axil_write('h2000 + 32 * k + 4 * word, value);
        begin
          do begin
            @(negedge clk);
            checks++;
            if (key_word(k, word) != old_value)
              fail($sformatf("key %0d word %0d changed before its write was accepted", k, word));
          end while (!(awvalid && awready));
          do @(negedge clk); while (!(bvalid && bready));
          repeat (3) @(posedge clk);
          @(negedge clk);
          checks++;
          if (key_word(k, word) != (word == 3 ? value & 'h801F0FFF : value))
            fail($sformatf(
                 "key %0d word %0d reads %h at the second cycle after B, written %h",
                 k,
                 word,
                 key_word(
                     k, word
                 ),
                 value
                 ));
        end
      join
    end
  endtask

  // A key word as the key table ports show it
  function automatic logic [31:0] key_word(int k, int word);
    case (word)
      0: return key_base[64*k+:32];
      1: return key_base[64*k+32+:32];
      2: return key_length[32*k+:32];
      default: return {key_valid[k], 10'd0, key_rights[5*k+:5], 4'd0, key_tag[12*k+:12]};
    endcase
  endfunction

  initial begin
    logic [31:0] data;
    int unmapped[$];

    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    awaddr  = '0;
    araddr  = '0;
    wdata   = '0;
    wstrb   = '0;

    // Access in the first cycle after reset: held by the master, then completes
    $display("reset: access presented in the first cycle after reset");
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    awaddr <= 16'h0010;
    wdata <= 32'h0000_00A5;
    wstrb <= 4'hF;
    awvalid <= 1'b1;
    wvalid <= 1'b1;
    araddr <= 16'h0000;
    arvalid <= 1'b1;
    @(posedge clk);
    checks++;
    if (awready || wready || arready) fail("ready high in the first cycle after reset");
    fork
      begin
        while (!(awvalid && awready)) @(posedge clk);
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        bready  <= 1'b1;
        @(posedge clk);
        while (!bvalid) @(posedge clk);
        bready <= 1'b0;
      end
      begin
        while (!(arvalid && arready)) @(posedge clk);
        arvalid <= 1'b0;
        rready  <= 1'b1;
        @(posedge clk);
        while (!rvalid) @(posedge clk);
        expect_eq("ID read after reset", rdata, 'h4D520001);
        rready <= 1'b0;
      end
    join
    @(posedge clk);
    check_read("NODE_ID written after reset", 'h0010, 'hA5);
    axil_write('h0010, 0);

    // Reset values
    $display("reset values: %0d registers", regs_table.size());
    foreach (regs_table[i]) begin
      model[regs_table[i].offset] = regs_table[i].reset_value;
      check_read(regs_table[i].name, regs_table[i].offset, regs_table[i].reset_value);
    end
    check_read("STATUS", 'h000C, 1);
    check_read("SQ_HEAD", 'h0070, sq_head);
    check_read("CQ_TAIL", 'h0090, cq_tail);
    for (int c = 0; c < 64; c++) check_read("counter at reset", 'h0100 + 4 * c, 0);
    for (int p = 0; p < NUM_PEERS; p++) check_peer(p, DISABLED, 0);
    for (int k = 0; k < 16; k++)
    for (int w = 0; w < 4; w++) check_read("key at reset", 'h2000 + 32 * k + 4 * w, 0);

    // Read and write every plain register with random data and strobes
    $display("read-write: random data and byte strobes");
    for (int round = 0; round < 4; round++) begin
      foreach (regs_table[i]) begin
        longint value;
        logic [3:0] strb;
        longint merged;
        if (regs_table[i].offset inside {'h0068, 'h0088, 'h004C}) continue;
        value = {$urandom};
        strb  = (round == 0) ? 4'hF : 4'($urandom_range(15, 0));
        axil_write(regs_table[i].offset, value, strb);
        merged = model[regs_table[i].offset];
        for (int b = 0; b < 4; b++) if (strb[b]) merged[b*8+:8] = value[b*8+:8];
        model[regs_table[i].offset] = merged & regs_table[i].rw_mask |
            (model[regs_table[i].offset] & ~regs_table[i].rw_mask);
        if (regs_table[i].rw_mask == 0) model[regs_table[i].offset] = regs_table[i].reset_value;
        check_read(regs_table[i].name, regs_table[i].offset, model[regs_table[i].offset]);
      end
    end

    // Configuration ports follow the registers
    expect_eq("cfg_enable", cfg_enable, model['h0008]);
    expect_eq("cfg_node_id", cfg_node_id, model['h0010]);
    expect_eq("cfg_mac", cfg_mac, (model['h0018] << 32) | model['h0014]);
    expect_eq("cfg_ip", cfg_ip, model['h001C]);
    expect_eq("cfg_udp_port", cfg_udp_port, model['h0020]);
    expect_eq("cfg_mtu", cfg_mtu, model['h0024]);
    expect_eq("cfg_hold", cfg_hold, model['h0028]);
    expect_eq("cfg_drr_quantum", cfg_drr_quantum, model['h002C]);
    expect_eq("cfg_rto", cfg_rto, model['h0030]);
    expect_eq("cfg_probe", cfg_probe, model['h0054]);
    expect_eq("cfg_retry_limit", cfg_retry_limit, model['h0034]);
    expect_eq("cfg_credit_max", cfg_credit_max, model['h0038]);
    expect_eq("cfg_credit_period", cfg_credit_period, model['h003C]);
    expect_eq("cfg_rx_throttle", cfg_rx_throttle, model['h0040]);
    expect_eq("cfg_irq_count", cfg_irq_count, model['h0044]);
    expect_eq("cfg_irq_time", cfg_irq_time, model['h0048]);
    expect_eq("cfg_sq_base", cfg_sq_base, (model['h0064] << 32) | model['h0060]);
    expect_eq("cfg_cq_base", cfg_cq_base, (model['h0084] << 32) | model['h0080]);
    expect_eq("sq_tail", sq_tail, model['h006C]);
    expect_eq("cq_head", cq_head, model['h008C]);

    // Read-only registers and unmapped addresses
    $display("read-only and unmapped addresses");
    axil_write('h0000, 'h12345678);
    axil_write('h0004, 'h12345678);
    axil_write('h0070, 'hFFFF);
    axil_write('h0090, 'hFFFF);
    check_read("ID after write", 'h0000, 'h4D520001);
    check_read("CAPS after write", 'h0004, (NUM_PEERS << 16) | (SLOT_W << 8) | NUM_PORTS);
    check_read("SQ_HEAD after write", 'h0070, sq_head);
    check_read("CQ_TAIL after write", 'h0090, cq_tail);
    sq_head <= 16'hBEEF;
    cq_tail <= 16'h0F0F;
    engine_idle <= 1'b0;
    check_read("SQ_HEAD follows input", 'h0070, 16'hBEEF);
    check_read("CQ_TAIL follows input", 'h0090, 16'h0F0F);
    check_read("STATUS busy", 'h000C, 0);
    engine_idle <= 1'b1;
    check_read("STATUS idle", 'h000C, 1);
    unmapped = '{
        'h0058,
        'h0074,
        'h0094,
        'h00FC,
        'h01F8,
        'h01FC,
        'h0FFC,
        'h1000 + 16 * NUM_PEERS,
        'h17F0,
        'h2010,
        'h21F0,
        'h2200,
        'h3000,
        'hFFFC
    };
    foreach (unmapped[i]) begin
      axil_write(unmapped[i], 'hFFFFFFFF);
      check_read("unmapped", unmapped[i], 0);
    end

    // Ring sizes: a write pulses the ring reset and clears the pointers
    $display("ring sizes and pointer reset");
    axil_write('h006C, 'h0123);
    axil_write('h008C, 'h0456);
    axil_write('h0068, 6);
    check_read("SQ_SIZE", 'h0068, 6);
    check_read("SQ_TAIL cleared", 'h006C, 0);
    check_read("CQ_HEAD kept", 'h008C, 'h0456);
    expect_eq("cfg_sq_size_log2", cfg_sq_size_log2, 6);
    expect_eq("sq ring reset pulses", sq_reset_pulses, 1);
    expect_eq("cq ring reset pulses", cq_reset_pulses, 0);
    axil_write('h0088, 4);
    check_read("CQ_SIZE", 'h0088, 4);
    check_read("CQ_HEAD cleared", 'h008C, 0);
    expect_eq("cfg_cq_size_log2", cfg_cq_size_log2, 4);
    expect_eq("cq ring reset pulses", cq_reset_pulses, 1);
    // Clamp sizes below 4 and above the ring slots
    axil_write('h0068, 2);
    check_read("SQ_SIZE clamped up", 'h0068, 4);
    expect_eq("cfg_sq_size_log2 clamped up", cfg_sq_size_log2, 4);
    axil_write('h0088, 0);
    check_read("CQ_SIZE clamped up", 'h0088, 4);
    axil_write('h0068, 15);
    check_read("SQ_SIZE clamped down", 'h0068, SLOT_W);
    axil_write('h0068, SLOT_W);
    axil_write('h0088, SLOT_W);
    check_read("SQ_SIZE back", 'h0068, SLOT_W);
    check_read("CQ_SIZE back", 'h0088, SLOT_W);

    // Interrupt
    $display("interrupt status and enable");
    axil_write('h0050, 1);
    @(posedge clk);
    irq_event <= 1'b1;
    @(posedge clk);
    irq_event <= 1'b0;
    @(posedge clk);
    expect_eq("irq after event", irq, 1);
    check_read("IRQ_STATUS set", 'h004C, 1);
    axil_write('h004C, 0);
    check_read("IRQ_STATUS kept by a zero write", 'h004C, 1);
    axil_write('h0050, 0);
    @(posedge clk);
    expect_eq("irq masked", irq, 0);
    axil_write('h004C, 1);
    check_read("IRQ_STATUS cleared", 'h004C, 0);
    axil_write('h0050, 1);
    @(posedge clk);
    expect_eq("irq after clear", irq, 0);

    // Counters: random increments, clear by write, saturation
    $display("counters: random increments");
    for (int c = 0; c < NUM_EVENT; c++) counter_model[c] = 0;
    for (int k = 0; k < 6; k++) bytes_model[k] = 0;
    counting = 1'b1;
    repeat (500) @(posedge clk);
    counting = 1'b0;
    repeat (2) @(posedge clk);
    counter_model[MEM_ERRORS] = mem_errors_model;
    for (int c = 0; c < NUM_EVENT; c++) check_read("counter", 'h0100 + 4 * c, counter_model[c]);
    for (int k = 0; k < 6; k++) begin
      check_read("byte counter low", 'h0100 + 4 * (FIRST_BYTE + 2 * k),
                 bytes_model[k] & 'hFFFFFFFF);
      check_read("byte counter high", 'h0100 + 4 * (FIRST_BYTE + 2 * k + 1), bytes_model[k] >> 32);
    end
    check_read("index 62", 'h0100 + 4 * 62, 0);
    check_read("index 63", 'h0100 + 4 * 63, 0);
    axil_write('h0100 + 4 * 7, 'h5A5A5A5A);
    axil_write('h0100 + 4 * 31, 0, 4'h0);
    axil_write('h0100 + 4 * 49, 0);
    check_read("counter 7 cleared", 'h0100 + 4 * 7, 0);
    check_read("counter 31 cleared", 'h0100 + 4 * 31, 0);
    check_read("counter 49 cleared", 'h0100 + 4 * 49, 0);
    check_read("counter 8 kept", 'h0100 + 4 * 8, counter_model[8]);
    check_read("counter 40 kept", 'h0100 + 4 * 40, counter_model[40]);
    counter_model[7]  = 0;
    counter_model[31] = 0;
    counter_model[49] = 0;
    byte_counters();
    $display("counters: saturation from a deposited value");
    $assertoff(0, dut.u_counters.u_counters_chk);
    @(negedge clk);
    dut.u_counters.counter_reg[3] = 32'hFFFF_FFFD;
    @(posedge clk);
    @(negedge clk);
    $asserton(0, dut.u_counters.u_counters_chk);
    extra_inc <= 64'h8;
    repeat (5) @(posedge clk);
    extra_inc <= '0;
    check_read("counter 3 saturated", 'h0100 + 4 * 3, 'hFFFFFFFF);
    mem_errors_counter();

    // Key table
    $display("key table");
    for (int k = 0; k < 16; k++) begin
      longint lo, hi, len, acc;
      lo  = {$urandom};
      hi  = {$urandom};
      len = {$urandom};
      acc = {$urandom};
      axil_write('h2000 + 32 * k + 'h0, lo);
      axil_write('h2000 + 32 * k + 'h4, hi);
      axil_write('h2000 + 32 * k + 'h8, len);
      axil_write('h2000 + 32 * k + 'hC, acc);
      check_read("key base lo", 'h2000 + 32 * k, lo);
      check_read("key base hi", 'h2000 + 32 * k + 4, hi);
      check_read("key length", 'h2000 + 32 * k + 8, len);
      check_read("key access", 'h2000 + 32 * k + 'hC, acc & 'h801F0FFF);
      expect_eq("key_base port", key_base[64*k+:64], (hi << 32) | lo);
      expect_eq("key_length port", key_length[32*k+:32], len);
      expect_eq("key_tag port", key_tag[12*k+:12], acc & 'hFFF);
      expect_eq("key_rights port", key_rights[5*k+:5], (acc >> 16) & 'h1F);
      expect_eq("key_valid port", key_valid[k], (acc >> 31) & 1);
    end
    // Write the access word of one key a byte lane at a time
    axil_write('h2000 + 32 * 5 + 'hC, 0);
    axil_write('h2000 + 32 * 5 + 'hC, 'hFFFFFFFF, 4'b0010);
    check_read("key access lane 1", 'h2000 + 32 * 5 + 'hC, 'h00000F00);
    axil_write('h2000 + 32 * 5 + 'hC, 'hFFFFFFFF, 4'b0100);
    check_read("key access lane 2", 'h2000 + 32 * 5 + 'hC, 'h001F0F00);
    axil_write('h2000 + 32 * 5 + 'hC, 'hFFFFFFFF, 4'b1001);
    check_read("key access lanes 0 and 3", 'h2000 + 32 * 5 + 'hC, 'h801F0FFF);
    axil_write('h2000 + 32 * 5 + 'hC, 0, 4'b0100);
    check_read("key access lane 2 cleared", 'h2000 + 32 * 5 + 'hC, 'h80000FFF);
    expect_eq("key_rights port of key 5", key_rights[5*5+:5], 0);
    expect_eq("key_valid port of key 5", key_valid[5], 1);
    key_timing();

    // Peer MAC and IP through registers and the lookup port
    $display("peer addresses");
    for (int p = 0; p < NUM_PEERS; p++) begin
      axil_write(peer_addr(p, 4), 'h11000000 + p);
      axil_write(peer_addr(p, 8), 'hABCD0000 + p);
      axil_write(peer_addr(p, 12), 'h0A000000 + p);
    end
    axil_write(peer_addr(9, 4), 'h00EE0000, 4'b0100);
    for (int p = 0; p < NUM_PEERS; p++) begin
      longint mac_lo;
      mac_lo = (p == 9) ? 'h11EE0009 : 'h11000000 + p;
      check_read("peer MAC_LO", peer_addr(p, 4), mac_lo);
      check_read("peer MAC_HI", peer_addr(p, 8), p);
      check_read("peer IP", peer_addr(p, 12), 'h0A000000 + p);
      @(posedge clk);
      peer_addr_index <= p;
      @(posedge clk);
      @(negedge clk);
      expect_eq("peer_addr_mac", peer_addr_mac, ((longint'(p)) << 32) | mac_lo);
      expect_eq("peer_addr_ip", peer_addr_ip, 'h0A000000 + p);
    end

    // Peer state machine
    $display("peers: DISABLED, UP and DOWN");
    open_q.delete();
    down_q.delete();
    axil_write(peer_addr(3, 0), (8'h21 << 8) | DOWN);
    axil_write(peer_addr(3, 0), (8'h21 << 8) | DISABLED);
    expect_pulses("writes to a disabled peer", none, none);
    check_peer(3, DISABLED, 0);
    axil_write(peer_addr(3, 0), (8'h21 << 8) | UP);
    expect_pulses("disabled to up", '{3}, none);
    check_peer(3, UP, 'h21);
    axil_write(peer_addr(3, 0), (8'h22 << 8) | UP);
    expect_pulses("up to up", none, none);
    check_peer(3, UP, 'h21);
    axil_write(peer_addr(3, 0), DISABLED);
    expect_pulses("up to disabled goes down", none, '{3});
    check_peer(3, DOWN, 'h21);
    axil_write(peer_addr(3, 0), DOWN);
    expect_pulses("down to down", none, none);

    // Leaving DOWN waits for the peer to be quiet
    $display("peers: leaving DOWN waits for peer_busy");
    peer_busy[3] <= 1'b1;
    axil_write(peer_addr(3, 0), (8'h30 << 8) | UP);
    repeat (100) @(posedge clk);
    expect_pulses("busy peer stays down", none, none);
    check_peer(3, DOWN, 'h21);
    axil_write(peer_addr(3, 0), (8'h31 << 8) | UP);
    repeat (100) @(posedge clk);
    check_peer(3, DOWN, 'h21);
    peer_busy[3] <= 1'b0;
    repeat (2 * NUM_PEERS) @(posedge clk);
    expect_pulses("quiet peer goes up", '{3}, none);
    check_peer(3, UP, 'h31);

    axil_write(peer_addr(3, 0), DOWN);
    expect_pulses("up to down", none, '{3});
    peer_busy[3] <= 1'b1;
    axil_write(peer_addr(3, 0), (8'h40 << 8) | UP);
    axil_write(peer_addr(3, 0), DISABLED);
    peer_busy[3] <= 1'b0;
    repeat (2 * NUM_PEERS) @(posedge clk);
    expect_pulses("pending request replaced by disable", none, none);
    check_peer(3, DISABLED, 'h31);

    // Hardware DOWN, also in the cycle of a register write
    $display("peers: hardware DOWN");
    axil_write(peer_addr(7, 0), (8'h07 << 8) | UP);
    axil_write(peer_addr(8, 0), (8'h08 << 8) | UP);
    expect_pulses("two peers up", '{7, 8}, none);
    @(posedge clk);
    hw_down_valid <= 1'b1;
    hw_down_index <= 8'd12;
    @(posedge clk);
    hw_down_valid <= 1'b0;
    expect_pulses("hardware down of a disabled peer", none, none);
    fork
      axil_write(peer_addr(8, 0), DOWN);
      begin
        while (!(awvalid && awready)) @(posedge clk);
        hw_down_valid <= 1'b1;
        hw_down_index <= 8'd7;
        @(posedge clk);
        hw_down_valid <= 1'b0;
      end
    join
    expect_pulses("hardware and register down together", none, '{7, 8});
    check_peer(7, DOWN, 'h07);
    check_peer(8, DOWN, 'h08);
    hw_down_valid <= 1'b1;
    hw_down_index <= 8'd7;
    @(posedge clk);
    hw_down_valid <= 1'b0;
    expect_pulses("hardware down of a down peer", none, none);
    check_read("RETRY_LIMIT counts the hardware DOWN", 'h0100 + 4 * 43, counter_model[43] + 1);

    // Several peers leaving DOWN at once
    axil_write(peer_addr(7, 0), (8'h70 << 8) | UP);
    axil_write(peer_addr(8, 0), (8'h80 << 8) | UP);
    repeat (2 * NUM_PEERS) @(posedge clk);
    checks++;
    if (open_q.size() != 2) fail($sformatf("expected two open pulses, got %p", open_q));
    open_q.delete();
    check_peer(7, UP, 'h70);
    check_peer(8, UP, 'h80);

    // Reset in the middle of traffic returns every register to its reset value
    $display("reset: in the middle of a write");
    fork
      axil_write('h0024, 1500);
      begin
        @(posedge clk);
        rst <= 1'b1;
      end
    join_any
    disable fork;
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    bready  <= 1'b0;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    check_read("MTU after reset", 'h0024, 4096);
    check_read("counter 8 after reset", 'h0100 + 4 * 8, 0);
    check_peer(7, DISABLED, 0);
    expect_eq("irq after reset", irq, 0);

    $display("end: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
