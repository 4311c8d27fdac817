// Decoder testbench
`timescale 1ns / 1ps

module tb_wqe_decode;

  localparam int NUM_PEERS = 32;
  localparam int SLOT_W = 10;
  localparam int WATCHDOG_CYCLES = 200_000;

  // Status codes
  localparam int ST_OK = 8'h00;
  localparam int ST_BAD_OPCODE = 8'h01;
  localparam int ST_BAD_FLAGS = 8'h02;
  localparam int ST_BAD_BLOCKS = 8'h03;
  localparam int ST_BAD_LENGTH = 8'h04;
  localparam int ST_BAD_ALIGN = 8'h05;
  localparam int ST_BAD_DEST = 8'h06;
  localparam int ST_DEST_NOT_UP = 8'h07;
  localparam int ST_OVER_MTU = 8'h08;
  localparam int ST_BAD_LKEY = 8'h09;

  // Local rights and the window every directed case uses unless it names another
  localparam logic [4:0] LOCAL_READ = 5'b00001;
  localparam logic [4:0] LOCAL_WRITE = 5'b00010;
  localparam logic [15:0] GOOD_KEY = 16'h0010;
  localparam logic [63:0] GOOD_ADDR = 64'h1000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic [12:0] cfg_mtu;
  logic [NUM_PEERS-1:0] peer_up;
  logic [15:0] key_valid = '0;
  logic [16*12-1:0] key_tag = '0;
  logic [16*5-1:0] key_rights = '0;
  logic [16*64-1:0] key_base = '0;
  logic [16*32-1:0] key_length = '0;
  logic s_valid;
  logic s_ready;
  logic [SLOT_W-1:0] s_slot;
  logic [255:0] s_header;
  logic m_valid;
  logic m_ready;
  logic [SLOT_W-1:0] m_slot;
  logic [3:0] m_opcode;
  logic m_fence;
  logic [2:0] m_blocks;
  logic [7:0] m_dest;
  logic [12:0] m_length;
  logic [7:0] m_status;
  logic cnt_wqe_error;
  logic [8:0] cnt_wqe_bad;

  mr_wqe_decode #(
      .NUM_PEERS(NUM_PEERS),
      .SLOT_W(SLOT_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .cfg_mtu(cfg_mtu),
      .peer_up(peer_up),
      .key_valid(key_valid),
      .key_tag(key_tag),
      .key_rights(key_rights),
      .key_base(key_base),
      .key_length(key_length),
      .s_wqe_valid(s_valid),
      .s_wqe_ready(s_ready),
      .s_wqe_slot(s_slot),
      .s_wqe_header(s_header),
      .m_dec_valid(m_valid),
      .m_dec_ready(m_ready),
      .m_dec_slot(m_slot),
      .m_dec_opcode(m_opcode),
      .m_dec_fence(m_fence),
      .m_dec_blocks(m_blocks),
      .m_dec_dest(m_dest),
      .m_dec_length(m_length),
      .m_dec_status(m_status),
      .m_dec_held(),
      .peer_hold_valid(),
      .peer_hold_index(),
      .cnt_wqe_error(cnt_wqe_error),
      .cnt_wqe_bad(cnt_wqe_bad)
  );

  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  int valid_pct = 100;
  int ready_pct = 100;
  int status_seen[int];

  // Stimulus and expectations
  logic [255:0] stim_q[$];
  logic [255:0] exp_header_q[$];
  int exp_slot_q[$];
  int exp_status_q[$];
  int exp_blocks_q[$];
  int sent = 0;
  int received = 0;
  int expected_errors = 0;
  int counted_errors = 0;
  int expected_by_status[10];
  int counted_by_status[10];

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // Key table rule on 128-bit sums
  function automatic bit key_passes(logic [15:0] key, logic [63:0] addr, int length,
                                    logic [4:0] right);
    int window = key[3:0];
    logic [127:0] access_end = 128'(addr) + 128'(length);
    logic [127:0] window_end = 128'(key_base[64*window+:64]) + 128'(key_length[32*window+:32]);
    if (!key_valid[window] || key_tag[12*window+:12] != key[15:4]) return 0;
    if ((key_rights[5*window+:5] & right) == 0 || addr < key_base[64*window+:64]) return 0;
    if (window_end > (128'(1) << 64)) return 0;
    return access_end <= window_end;
  endfunction

  task automatic set_window(int window, bit valid, int tag, logic [4:0] rights, logic [63:0] base,
                            logic [31:0] length);
    key_valid[window] = valid;
    key_tag[12*window+:12] = 12'(tag);
    key_rights[5*window+:5] = rights;
    key_base[64*window+:64] = base;
    key_length[32*window+:32] = length;
  endtask

  // Reference model of the validation table
  function automatic void model(input logic [255:0] h, output int status, output int blocks);
    int opcode, opcode_rsvd, flags, field_blocks, dest, length, padded;
    bit is_put, is_get, is_atomic, is_inline;
    logic [63:0] raddr, laddr;
    logic [15:0] lkey;
    opcode = h[3:0];
    opcode_rsvd = h[7:4];
    flags = h[15:8];
    field_blocks = h[23:16];
    dest = h[31:24];
    length = h[47:32];
    raddr = h[127:64];
    laddr = h[191:128];
    lkey = h[207:192];
    is_put = (opcode == 1);
    is_get = (opcode == 2);
    is_atomic = (opcode == 3) || (opcode == 4);
    is_inline = is_put && flags[1];
    blocks = (field_blocks >= 1 && field_blocks <= 4) ? field_blocks : 1;
    if (opcode > 4 || opcode_rsvd != 0) status = ST_BAD_OPCODE;
    else if ((flags & 8'hFC) != 0 || (flags[1] && !is_put)) status = ST_BAD_FLAGS;
    else if (field_blocks < 1 || field_blocks > 4) status = ST_BAD_BLOCKS;
    else if (field_blocks != (is_inline ? 1 + (length + 31) / 32 : 1)) status = ST_BAD_BLOCKS;
    else if (opcode == 0) status = ST_OK;
    else if ((is_put || is_get) && (length < 1 || length > 4096 || (is_inline && length > 96)))
      status = ST_BAD_LENGTH;
    else if (is_atomic && length != 8) status = ST_BAD_LENGTH;
    else if (128'(raddr) + 128'(length) > (128'(1) << 64)) status = ST_BAD_LENGTH;
    else if (is_atomic && raddr % 8 != 0) status = ST_BAD_ALIGN;
    else if (dest >= NUM_PEERS) status = ST_BAD_DEST;
    else if (!peer_up[dest]) status = ST_DEST_NOT_UP;
    else begin
      padded = is_atomic ? 16 : ((length + 15) / 16) * 16;
      if (padded > cfg_mtu) status = ST_OVER_MTU;
      else if (is_put && !is_inline && !key_passes(lkey, laddr, length, LOCAL_READ))
        status = ST_BAD_LKEY;
      else if (is_get && !key_passes(lkey, laddr, length, LOCAL_WRITE)) status = ST_BAD_LKEY;
      else status = ST_OK;
    end
  endfunction

  function automatic logic [255:0] make_wqe(int opcode, int flags, int blocks, int dest, int length,
                                            logic [63:0] raddr, logic [63:0] laddr = GOOD_ADDR,
                                            logic [15:0] lkey = GOOD_KEY);
    logic [255:0] h;
    h = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    h[7:0] = opcode[7:0];
    h[15:8] = flags[7:0];
    h[23:16] = blocks[7:0];
    h[31:24] = dest[7:0];
    h[47:32] = length[15:0];
    h[127:64] = raddr;
    if (opcode == 1 || opcode == 2) begin
      h[191:128] = laddr;
      h[207:192] = lkey;
    end
    return h;
  endfunction

  // Driver: present headers with gaps, hold until taken
  int slot_next = 0;

  always @(posedge clk) begin
    if (rst) begin
      s_valid <= 1'b0;
    end else begin
      if (s_valid && s_ready) begin
        int status;
        int blocks;
        model(s_header, status, blocks);
        exp_header_q.push_back(s_header);
        exp_slot_q.push_back(s_slot);
        exp_status_q.push_back(status);
        exp_blocks_q.push_back(blocks);
        if (status != ST_OK) expected_errors++;
        if (status >= ST_BAD_OPCODE && status <= ST_BAD_LKEY) expected_by_status[status]++;
        sent++;
      end
      if (!s_valid || s_ready) begin
        if (stim_q.size() > 0 && $urandom_range(99, 0) < valid_pct) begin
          s_valid <= 1'b1;
          s_header <= stim_q.pop_front();
          s_slot <= slot_next[SLOT_W-1:0];
          slot_next <= slot_next + 1;
        end else begin
          s_valid <= 1'b0;
        end
      end
    end
  end

  // Monitor: compare every decoded WQE with the model
  always @(posedge clk) begin
    if (rst) begin
      m_ready <= 1'b0;
    end else begin
      if (cnt_wqe_error) counted_errors++;
      for (int b = 0; b < 9; b++) if (cnt_wqe_bad[b]) counted_by_status[b+1]++;
      if (m_valid && m_ready) begin
        logic [255:0] h;
        int status;
        int blocks;
        int slot;
        h = exp_header_q.pop_front();
        status = exp_status_q.pop_front();
        blocks = exp_blocks_q.pop_front();
        slot = exp_slot_q.pop_front();
        checks++;
        received++;
        status_seen[status] = 1;
        if (m_status != status)
          fail($sformatf("status %02h, expected %02h for header %h", m_status, status, h[127:0]));
        if (m_blocks != blocks) fail($sformatf("blocks %0d, expected %0d", m_blocks, blocks));
        if (m_slot != slot) fail($sformatf("slot %0d, expected %0d", m_slot, slot));
        if (m_opcode != h[3:0] || m_fence != h[8] || m_dest != h[31:24] || m_length != h[44:32])
          fail("decoded fields differ from the header");
      end
      m_ready <= ($urandom_range(99, 0) < ready_pct);
    end
  end

  task automatic drain();
    while (stim_q.size() > 0 || s_valid || exp_header_q.size() > 0) @(posedge clk);
    repeat (3) @(posedge clk);
  endtask

  // Directed cases, expected statuses written from the validation table
  logic [255:0] case_header_q[$];
  int case_status_q[$];

  task automatic add_case(logic [255:0] h, int status);
    case_header_q.push_back(h);
    case_status_q.push_back(status);
  endtask

  task automatic run_cases(int mtu);
    int status, blocks;
    cfg_mtu <= 13'(mtu);
    @(posedge clk);
    $display("directed: %0d cases at MTU %0d", case_header_q.size(), mtu);
    for (int i = 0; i < case_header_q.size(); i++) begin
      model(case_header_q[i], status, blocks);
      checks++;
      if (status != case_status_q[i])
        fail($sformatf(
             "model gives %02h for case %0d at MTU %0d, table says %02h",
             status,
             i,
             mtu,
             case_status_q[i]
             ));
      stim_q.push_back(case_header_q[i]);
    end
    case_header_q.delete();
    case_status_q.delete();
    drain();
  endtask

  task automatic directed();
    // Opcode and reserved bits
    add_case(make_wqe(5, 0, 1, 1, 8, 0), ST_BAD_OPCODE);
    add_case(make_wqe(8'h12, 0, 1, 1, 8, 0), ST_BAD_OPCODE);
    add_case(make_wqe(8'h0F, 8'hFF, 0, 99, 0, 0), ST_BAD_OPCODE);
    // Flags
    add_case(make_wqe(1, 8'h04, 1, 1, 64, 0), ST_BAD_FLAGS);
    add_case(make_wqe(2, 8'h02, 1, 1, 64, 0), ST_BAD_FLAGS);
    add_case(make_wqe(0, 8'h02, 1, 1, 64, 0), ST_BAD_FLAGS);
    add_case(make_wqe(1, 8'h01, 1, 1, 64, 0), ST_OK);
    // Block counts
    add_case(make_wqe(1, 0, 0, 1, 64, 0), ST_BAD_BLOCKS);
    add_case(make_wqe(1, 0, 5, 1, 64, 0), ST_BAD_BLOCKS);
    add_case(make_wqe(1, 0, 255, 1, 64, 0), ST_BAD_BLOCKS);
    add_case(make_wqe(1, 0, 2, 1, 64, 0), ST_BAD_BLOCKS);
    add_case(make_wqe(0, 0, 3, 1, 64, 0), ST_BAD_BLOCKS);
    add_case(make_wqe(0, 8'h01, 1, 200, 0, 0), ST_OK);
    // Inline PUT: 96 and 97 bytes, block counts at the edges
    add_case(make_wqe(1, 8'h02, 4, 1, 96, 0), ST_OK);
    add_case(make_wqe(1, 8'h02, 4, 1, 97, 0), ST_BAD_BLOCKS);
    add_case(make_wqe(1, 8'h02, 5, 1, 97, 0), ST_BAD_BLOCKS);
    add_case(make_wqe(1, 8'h02, 2, 1, 1, 0), ST_OK);
    add_case(make_wqe(1, 8'h02, 2, 1, 32, 0), ST_OK);
    add_case(make_wqe(1, 8'h02, 2, 1, 33, 0), ST_BAD_BLOCKS);
    add_case(make_wqe(1, 8'h02, 3, 1, 33, 0), ST_OK);
    add_case(make_wqe(1, 8'h02, 1, 1, 0, 0), ST_BAD_LENGTH);
    // Length 0, 1, 4096 and 4097
    add_case(make_wqe(1, 0, 1, 1, 0, 0), ST_BAD_LENGTH);
    add_case(make_wqe(1, 0, 1, 1, 1, 0), ST_OK);
    add_case(make_wqe(1, 0, 1, 1, 4096, 0), ST_OK);
    add_case(make_wqe(1, 0, 1, 1, 4097, 0), ST_BAD_LENGTH);
    add_case(make_wqe(2, 0, 1, 1, 0, 0), ST_BAD_LENGTH);
    add_case(make_wqe(2, 0, 1, 1, 4096, 0), ST_OK);
    add_case(make_wqe(2, 0, 1, 1, 4097, 0), ST_BAD_LENGTH);
    add_case(make_wqe(2, 0, 1, 1, 16'hFFFF, 0), ST_BAD_LENGTH);
    add_case(make_wqe(2, 0, 1, 1, 16'h2000, 0), ST_BAD_LENGTH);
    // Atomics: length exactly 8, 8-byte aligned
    add_case(make_wqe(3, 0, 1, 1, 8, 64'h1000), ST_OK);
    add_case(make_wqe(4, 0, 1, 1, 8, 64'h1008), ST_OK);
    add_case(make_wqe(3, 0, 1, 1, 7, 64'h1000), ST_BAD_LENGTH);
    add_case(make_wqe(4, 0, 1, 1, 16, 64'h1000), ST_BAD_LENGTH);
    add_case(make_wqe(3, 0, 1, 1, 8, 64'h1004), ST_BAD_ALIGN);
    add_case(make_wqe(4, 0, 1, 1, 8, 64'h1001), ST_BAD_ALIGN);
    // Destination range and state, peer 5 is down
    add_case(make_wqe(1, 0, 1, 31, 64, 0), ST_OK);
    add_case(make_wqe(1, 0, 1, 32, 64, 0), ST_BAD_DEST);
    add_case(make_wqe(2, 0, 1, 255, 64, 0), ST_BAD_DEST);
    add_case(make_wqe(1, 0, 1, 5, 64, 0), ST_DEST_NOT_UP);
    add_case(make_wqe(3, 0, 1, 5, 8, 0), ST_DEST_NOT_UP);
    run_cases(4096);

    // Padded length at and above the MTU
    add_case(make_wqe(1, 0, 1, 1, 992, 0), ST_OK);
    add_case(make_wqe(1, 0, 1, 1, 993, 0), ST_OVER_MTU);
    add_case(make_wqe(2, 0, 1, 1, 1000, 0), ST_OVER_MTU);
    add_case(make_wqe(1, 8'h02, 4, 1, 96, 0), ST_OK);
    run_cases(1000);
    add_case(make_wqe(1, 0, 1, 1, 1000, 0), ST_OK);
    add_case(make_wqe(2, 0, 1, 1, 1008, 0), ST_OK);
    add_case(make_wqe(2, 0, 1, 1, 1009, 0), ST_OVER_MTU);
    add_case(make_wqe(1, 0, 1, 5, 2000, 0), ST_DEST_NOT_UP);
    run_cases(1008);
    add_case(make_wqe(3, 0, 1, 1, 8, 0), ST_OK);
    add_case(make_wqe(1, 0, 1, 1, 16, 0), ST_OK);
    add_case(make_wqe(1, 0, 1, 1, 17, 0), ST_OVER_MTU);
    run_cases(16);
    add_case(make_wqe(4, 0, 1, 1, 8, 0), ST_OVER_MTU);
    add_case(make_wqe(1, 0, 1, 1, 1, 0), ST_OVER_MTU);
    add_case(make_wqe(0, 0, 1, 1, 4000, 0), ST_OK);
    run_cases(15);

    // RADDR + LENGTH at and past 2^64, ahead of the later checks
    add_case(make_wqe(1, 0, 1, 1, 16, 64'hFFFF_FFFF_FFFF_FFF0), ST_OK);
    add_case(make_wqe(1, 0, 1, 1, 17, 64'hFFFF_FFFF_FFFF_FFF0), ST_BAD_LENGTH);
    add_case(make_wqe(2, 0, 1, 1, 4096, 64'hFFFF_FFFF_FFFF_FFFF), ST_BAD_LENGTH);
    add_case(make_wqe(2, 0, 1, 1, 1, 64'hFFFF_FFFF_FFFF_FFFF), ST_OK);
    add_case(make_wqe(1, 8'h02, 2, 1, 32, 64'hFFFF_FFFF_FFFF_FFF0), ST_BAD_LENGTH);
    add_case(make_wqe(3, 0, 1, 1, 8, 64'hFFFF_FFFF_FFFF_FFF8), ST_OK);
    add_case(make_wqe(4, 0, 1, 1, 8, 64'hFFFF_FFFF_FFFF_FFFC), ST_BAD_LENGTH);
    add_case(make_wqe(3, 0, 1, 200, 8, 64'hFFFF_FFFF_FFFF_FFF8), ST_BAD_DEST);
    add_case(make_wqe(1, 0, 1, 200, 8, 64'hFFFF_FFFF_FFFF_FFFC, 0, 16'h0054), ST_BAD_LENGTH);
    add_case(make_wqe(2, 0, 1, 1, 4096, 64'hFFFF_FFFE_FFFF_FFF0), ST_OK);
    add_case(make_wqe(0, 0, 1, 1, 4096, 64'hFFFF_FFFF_FFFF_FFFF), ST_OK);

    // Local keys: rights, bounds, tags, the top of the address space
    add_case(make_wqe(1, 0, 1, 1, 4096, 0, 64'h10_0000, 16'h0021), ST_OK);
    add_case(make_wqe(1, 0, 1, 1, 4096, 0, 64'h10_0001, 16'h0021), ST_BAD_LKEY);
    add_case(make_wqe(1, 0, 1, 1, 1, 0, 64'h0F_FFFF, 16'h0021), ST_BAD_LKEY);
    add_case(make_wqe(1, 0, 1, 1, 1, 0, 64'h10_0FFF, 16'h0021), ST_OK);
    add_case(make_wqe(2, 0, 1, 1, 16, 0, 64'h10_0000, 16'h0021), ST_BAD_LKEY);
    add_case(make_wqe(2, 0, 1, 1, 4096, 0, 64'h20_0000, 16'h0032), ST_OK);
    add_case(make_wqe(1, 0, 1, 1, 16, 0, 64'h20_0000, 16'h0032), ST_BAD_LKEY);
    add_case(make_wqe(1, 0, 1, 1, 16, 0, 64'h10_0000, 16'h0031), ST_BAD_LKEY);
    add_case(make_wqe(2, 0, 1, 1, 4096, 0, 64'hFFFF_FFFF_FFFF_F000, 16'h0043), ST_OK);
    add_case(make_wqe(2, 0, 1, 1, 16, 0, 64'hFFFF_FFFF_FFFF_FFF8, 16'h0043), ST_BAD_LKEY);
    add_case(make_wqe(1, 0, 1, 1, 16, 0, 64'h1000, 16'h0054), ST_BAD_LKEY);
    add_case(make_wqe(1, 0, 1, 1, 1, 0, 64'h30_0000, 16'h0065), ST_BAD_LKEY);
    add_case(make_wqe(1, 8'h02, 2, 1, 16, 0, 64'h1000, 16'h0054), ST_OK);
    add_case(make_wqe(1, 0, 1, 5, 16, 0, 64'h1000, 16'h0054), ST_DEST_NOT_UP);
    run_cases(4096);
    add_case(make_wqe(2, 0, 1, 1, 2000, 0, 64'h1000, 16'h0054), ST_OVER_MTU);
    add_case(make_wqe(2, 0, 1, 1, 1024, 0, 64'h1000, 16'h0054), ST_BAD_LKEY);
    run_cases(1024);
  endtask

  // Windows of the directed cases
  task automatic directed_windows();
    for (int w = 0; w < 16; w++) set_window(w, 0, 0, 0, 0, 0);
    set_window(0, 1, 12'h001, LOCAL_READ | LOCAL_WRITE, 64'h0, 32'hFFFF_FFFF);
    set_window(1, 1, 12'h002, LOCAL_READ, 64'h10_0000, 32'h1000);
    set_window(2, 1, 12'h003, LOCAL_WRITE, 64'h20_0000, 32'h1000);
    set_window(3, 1, 12'h004, LOCAL_READ | LOCAL_WRITE, 64'hFFFF_FFFF_FFFF_F000, 32'h1000);
    set_window(4, 0, 12'h005, LOCAL_READ | LOCAL_WRITE, 64'h0, 32'hFFFF_FFFF);
    set_window(5, 1, 12'h006, LOCAL_READ | LOCAL_WRITE, 64'h30_0000, 32'd0);
  endtask

  // Random windows, some at the top of the address space
  task automatic random_windows();
    for (int w = 0; w < 16; w++) begin
      logic [63:0] base = {$urandom, $urandom};
      logic [31:0] length = $urandom_range(99) < 50 ? $urandom_range(16384) : $urandom;
      if ($urandom_range(99) < 20) base = 64'hFFFF_FFFF_FFFF_FFFF - 64'($urandom_range(16384));
      set_window(w, $urandom_range(99) < 85, $urandom_range(3), 5'($urandom), base, length);
    end
  endtask

  // Random headers biased toward valid ones
  function automatic logic [255:0] random_wqe();
    int opcode, flags, blocks, dest, length;
    logic [63:0] raddr;
    int pick;
    pick   = $urandom_range(99, 0);
    opcode = (pick < 90) ? $urandom_range(4, 0) : $urandom_range(255, 0);
    flags  = ($urandom_range(99, 0) < 90) ? $urandom_range(3, 0) : $urandom_range(255, 0);
    if (opcode != 1 && $urandom_range(99, 0) < 80) flags = flags & 1;
    length = $urandom_range(99, 0) < 50 ? $urandom_range(130, 0) : $urandom_range(4200, 0);
    if ((opcode == 3 || opcode == 4) && $urandom_range(99, 0) < 70) length = 8;
    if (opcode == 1 && flags[1]) blocks = 1 + (length + 31) / 32;
    else blocks = 1;
    if ($urandom_range(99, 0) < 10) blocks = $urandom_range(255, 0);
    dest  = $urandom_range(99, 0) < 90 ? $urandom_range(NUM_PEERS - 1, 0) : $urandom_range(255, 0);
    raddr = {$urandom, $urandom};
    if ($urandom_range(99, 0) < 70) raddr[2:0] = 3'd0;
    if ($urandom_range(99) < 5) raddr = 64'hFFFF_FFFF_FFFF_FFFF - 64'($urandom_range(8192));
    begin
      int window = $urandom_range(15);
      int tag = $urandom_range(99) < 85 ? int'(key_tag[12*window+:12]) : $urandom_range(3);
      logic [63:0] base = key_base[64*window+:64];
      logic [63:0] laddr;
      pick = $urandom_range(99);
      if (pick < 30) laddr = base + 64'($urandom_range(16)) - 64'd8;
      else if (pick < 60)
        laddr = base + 64'(key_length[32*window+:32]) - 64'(length) + 64'($urandom_range(
            16
        )) - 64'd8;
      else if (pick < 90) laddr = base + 64'($urandom_range(65535));
      else laddr = {$urandom, $urandom};
      return make_wqe(opcode, flags, blocks, dest, length, raddr, laddr, {tag[11:0], window[3:0]});
    end
  endfunction

  task automatic random_phase(int count, int v_pct, int r_pct);
    valid_pct = v_pct;
    ready_pct = r_pct;
    for (int i = 0; i < count; i++) stim_q.push_back(random_wqe());
    drain();
  endtask

  initial begin
    cfg_mtu = 13'd4096;
    peer_up = 32'hFFFF_FFDF;
    s_valid = 1'b0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    valid_pct = 60;
    ready_pct = 60;
    directed_windows();
    directed();

    for (int phase = 0; phase < 6; phase++) begin
      cfg_mtu <= (phase % 3 == 0) ? 13'd4096 : 13'($urandom_range(4096, 16));
      peer_up <= {$urandom};
      random_windows();
      @(posedge clk);
      $display("random: phase %0d, MTU %0d, peers up %h", phase, cfg_mtu, peer_up);
      random_phase(1000, 30 + 14 * phase, 100 - 12 * phase);
    end

    // Full rate: one WQE a cycle with no bubble
    $display("rate: back-to-back headers");
    begin
      longint start;
      valid_pct = 100;
      ready_pct = 100;
      for (int i = 0; i < 500; i++) stim_q.push_back(random_wqe());
      @(posedge clk);
      start = cycle;
      drain();
      $display("rate: 500 WQEs in %0d cycles", cycle - start);
      checks++;
      if (cycle - start > 500 + 10) fail("decoder did not take one WQE a cycle");
    end

    // Every status code seen at least once
    for (int code = 0; code <= ST_BAD_LKEY; code++) begin
      checks++;
      if (!status_seen.exists(code)) fail($sformatf("status %02h never produced", code));
    end

    checks++;
    if (counted_errors != expected_errors)
      fail($sformatf("error pulses %0d, expected %0d", counted_errors, expected_errors));
    for (int code = ST_BAD_OPCODE; code <= ST_BAD_LKEY; code++) begin
      checks++;
      if (counted_by_status[code] != expected_by_status[code])
        fail($sformatf(
             "status %02h pulses %0d, expected %0d",
             code,
             counted_by_status[code],
             expected_by_status[code]
             ));
    end
    if (sent != received) fail($sformatf("sent %0d, received %0d", sent, received));

    $display("end: %0d WQEs, %0d failing, %0d checks, %0d errors", received, expected_errors,
             checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
