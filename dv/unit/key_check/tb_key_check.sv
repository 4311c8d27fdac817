// Key check testbench
`timescale 1ns / 1ps

module tb_key_check;

  localparam int USER_W = 16;
  localparam int WATCHDOG_CYCLES = 200_000;
  localparam logic [63:0] TOP = 64'hFFFF_FFFF_FFFF_FFFF;

  // Rights, one bit each
  localparam logic [4:0] LOCAL_READ = 5'b00001;
  localparam logic [4:0] LOCAL_WRITE = 5'b00010;
  localparam logic [4:0] REMOTE_READ = 5'b00100;
  localparam logic [4:0] REMOTE_WRITE = 5'b01000;
  localparam logic [4:0] REMOTE_ATOMIC = 5'b10000;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  logic [15:0] key_valid = '0;
  logic [16*12-1:0] key_tag = '0;
  logic [16*5-1:0] key_rights = '0;
  logic [16*64-1:0] key_base = '0;
  logic [16*32-1:0] key_length = '0;
  logic s_valid = 1'b0;
  logic [15:0] s_key = '0;
  logic [63:0] s_addr = '0;
  logic [12:0] s_length = '0;
  logic [4:0] s_right = '0;
  logic [USER_W-1:0] s_user = '0;
  logic m_valid;
  logic m_pass;
  logic [USER_W-1:0] m_user;

  mr_key_check #(
      .USER_W(USER_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .key_valid(key_valid),
      .key_tag(key_tag),
      .key_rights(key_rights),
      .key_base(key_base),
      .key_length(key_length),
      .s_valid(s_valid),
      .s_key(s_key),
      .s_addr(s_addr),
      .s_length(s_length),
      .s_right(s_right),
      .s_user(s_user),
      .m_valid(m_valid),
      .m_pass(m_pass),
      .m_user(m_user)
  );

  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  int passes = 0;
  int fails = 0;

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // Reference model of the key table rule, on 128-bit sums
  function automatic bit model(logic [15:0] key, logic [63:0] addr, int length, logic [4:0] right);
    int window = key[3:0];
    logic [127:0] access_end = 128'(addr) + 128'(length);
    logic [127:0] window_end = 128'(key_base[64*window+:64]) + 128'(key_length[32*window+:32]);
    logic [127:0] space_end = 128'(1) << 64;
    if (!key_valid[window]) return 0;
    if (key_tag[12*window+:12] != key[15:4]) return 0;
    if ((key_rights[5*window+:5] & right) == 0) return 0;
    if (addr < key_base[64*window+:64]) return 0;
    if (access_end > space_end || window_end > space_end) return 0;
    return access_end <= window_end;
  endfunction

  // Written as the flops of the register file would be, after the clock edge
  task automatic set_window(int window, bit valid, int tag, logic [4:0] rights, logic [63:0] base,
                            logic [31:0] length);
    key_valid[window] <= valid;
    key_tag[12*window+:12] <= 12'(tag);
    key_rights[5*window+:5] <= rights;
    key_base[64*window+:64] <= base;
    key_length[32*window+:32] <= length;
  endtask

  // Expectations, recorded as each access enters
  typedef struct {
    longint in_cycle;
    bit pass;
    logic [USER_W-1:0] user;
    string what;
  } expect_t;
  expect_t expect_q[$];
  int user_next = 0;

  // Monitor: exact latency, user bits and verdict
  always @(posedge clk) begin
    if (!rst && m_valid) begin
      expect_t e;
      checks++;
      if (expect_q.size() == 0) begin
        fail("result without an access");
      end else begin
        e = expect_q.pop_front();
        if (cycle - e.in_cycle != dut.LATENCY)
          fail(
              $sformatf(
              "%s: result after %0d cycles, LATENCY is %0d", e.what, cycle - e.in_cycle, dut.LATENCY
              ));
        if (m_user != e.user) fail($sformatf("%s: user %h, expected %h", e.what, m_user, e.user));
        if (m_pass != e.pass) fail($sformatf("%s: pass %0d, expected %0d", e.what, m_pass, e.pass));
        if (e.pass) passes++;
        else fails++;
      end
    end
  end

  // Stimulus: an access, and optionally a window written as it is presented
  typedef struct {
    logic [15:0] key;
    logic [63:0] addr;
    int length;
    logic [4:0] right;
    string what;
    int table_says;
    bit change;
    int change_window;
    bit change_valid;
    int change_tag;
    logic [4:0] change_rights;
    logic [63:0] change_base;
    logic [31:0] change_length;
  } stim_t;
  stim_t stim_q[$];
  int valid_pct = 100;
  string presented_what;
  int presented_says;

  // Driver: the model judges an access at the clock edge where the DUT takes
  // it, against the table of that edge
  always @(posedge clk) begin
    expect_t e;
    stim_t   t;
    if (rst) begin
      s_valid <= 1'b0;
    end else begin
      if (s_valid) begin
        e.pass = model(s_key, s_addr, int'(s_length), s_right);
        if (presented_says >= 0) begin
          checks++;
          if (e.pass != presented_says[0])
            fail($sformatf(
                 "%s: model gives %0d, the rule says %0d", presented_what, e.pass, presented_says));
        end
        e.in_cycle = cycle;
        e.user = s_user;
        e.what = presented_what;
        expect_q.push_back(e);
      end
      if (stim_q.size() > 0 && $urandom_range(99) < valid_pct) begin
        t = stim_q.pop_front();
        if (t.change) begin
          key_valid[t.change_window] <= t.change_valid;
          key_tag[12*t.change_window+:12] <= 12'(t.change_tag);
          key_rights[5*t.change_window+:5] <= t.change_rights;
          key_base[64*t.change_window+:64] <= t.change_base;
          key_length[32*t.change_window+:32] <= t.change_length;
        end
        s_valid <= 1'b1;
        s_key <= t.key;
        s_addr <= t.addr;
        s_length <= 13'(t.length);
        s_right <= t.right;
        s_user <= USER_W'(user_next);
        user_next <= user_next + 1;
        presented_what <= t.what;
        presented_says <= t.table_says;
      end else begin
        s_valid <= 1'b0;
      end
    end
  end

  // Queue one access, with the verdict the rule gives when known
  task automatic present(logic [15:0] key, logic [63:0] addr, int length, logic [4:0] right,
                         string what, int table_says = -1);
    stim_t t;
    t.key = key;
    t.addr = addr;
    t.length = length;
    t.right = right;
    t.what = what;
    t.table_says = table_says;
    t.change = 0;
    stim_q.push_back(t);
  endtask

  // Queue a window write that lands with the last access queued
  task automatic change_with_last(int window, bit valid, int tag, logic [4:0] rights,
                                  logic [63:0] base, logic [31:0] length);
    stim_q[$].change = 1;
    stim_q[$].change_window = window;
    stim_q[$].change_valid = valid;
    stim_q[$].change_tag = tag;
    stim_q[$].change_rights = rights;
    stim_q[$].change_base = base;
    stim_q[$].change_length = length;
  endtask

  task automatic drain();
    while (stim_q.size() > 0 || s_valid || expect_q.size() > 0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // Directed edges, expected verdicts written from the key table rule
  task automatic directed();
    $display("directed: windows at the edges");
    valid_pct = 100;
    set_window(0, 1, 12'h123, 5'h1F, 64'h1000, 32'h100);
    set_window(1, 1, 12'h001, LOCAL_READ | LOCAL_WRITE, 64'hFFFF_FFFF_FFFF_F000, 32'h1000);
    set_window(2, 1, 12'h002, LOCAL_READ, 64'hFFFF_FFFF_FFFF_F800, 32'h1000);
    set_window(3, 1, 12'h003, 5'h1F, 64'h2000, 32'd0);
    set_window(4, 1, 12'hFFF, LOCAL_WRITE, 64'h0, 32'hFFFF_FFFF);
    set_window(5, 0, 12'h005, 5'h1F, 64'h0, 32'hFFFF_FFFF);
    set_window(6, 1, 12'h006, REMOTE_READ | REMOTE_WRITE | REMOTE_ATOMIC, 64'h0, 32'hFFFF_FFFF);
    set_window(7, 1, 12'h007, LOCAL_READ, 64'h0000_0001_FFFF_FF00, 32'h0000_0200);
    @(posedge clk);

    // Window 0 covers 0x1000 to 0x10FF
    present(16'h1230, 64'h1000, 256, LOCAL_READ, "exact fit", 1);
    present(16'h1230, 64'h1000, 257, LOCAL_READ, "one past the end", 0);
    present(16'h1230, 64'h1001, 256, LOCAL_READ, "shifted one up", 0);
    present(16'h1230, 64'h0FFF, 1, LOCAL_READ, "one below the base", 0);
    present(16'h1230, 64'h10FF, 1, LOCAL_WRITE, "last byte", 1);
    present(16'h1230, 64'h1100, 1, LOCAL_WRITE, "first byte after", 0);
    present(16'h1230, 64'h1080, 0, LOCAL_WRITE, "length 0 inside", 1);
    present(16'h1231, 64'h1000, 1, LOCAL_READ, "tag of another window", 0);
    present(16'h1220, 64'h1000, 1, LOCAL_READ, "wrong tag", 0);
    present(16'h1230, 64'h1000, 1, 5'd0, "no right asked", 0);

    // Window 1 ends exactly at 2^64
    present(16'h0011, 64'hFFFF_FFFF_FFFF_F000, 4096, LOCAL_READ, "fit to the top", 1);
    present(16'h0011, TOP, 1, LOCAL_WRITE, "last byte of the space", 1);
    present(16'h0011, TOP, 2, LOCAL_WRITE, "sum wraps by one", 0);
    present(16'h0011, 64'hFFFF_FFFF_FFFF_FFF8, 4096, LOCAL_READ, "sum wraps far", 0);
    present(16'h0011, 64'hFFFF_FFFF_FFFF_EFFF, 1, LOCAL_READ, "below the top window", 0);
    present(16'h0011, 64'hFFFF_FFFF_FFFF_F000, 4096, REMOTE_READ, "right not granted", 0);
    present(16'h0011, 64'h0, 0, LOCAL_READ, "address 0, length 0, below the top window", 0);

    // Window 2 would end past 2^64, so it grants nothing
    present(16'h0022, 64'hFFFF_FFFF_FFFF_F800, 1, LOCAL_READ, "window end wraps", 0);
    present(16'h0022, 64'hFFFF_FFFF_FFFF_FF00, 16, LOCAL_READ, "inside a wrapping window", 0);

    // Window 3 has length 0
    present(16'h0033, 64'h2000, 1, LOCAL_READ, "empty window", 0);
    present(16'h0033, 64'h1FFF, 1, LOCAL_READ, "below an empty window", 0);

    // Window 4 spans 0 to 2^32 - 2
    present(16'hFFF4, 64'hFFFF_F000, 4095, LOCAL_WRITE, "large window end", 1);
    present(16'hFFF4, 64'hFFFF_F000, 4096, LOCAL_WRITE, "large window one over", 0);
    present(16'hFFF4, 64'h1_0000_0000, 1, LOCAL_WRITE, "above 2^32", 0);
    present(16'hFFF4, 64'h0, 4096, LOCAL_READ, "read not granted", 0);

    // Invalid window, remote rights only
    present(16'h0055, 64'h1000, 1, LOCAL_READ, "invalid window", 0);
    present(16'h0066, 64'h1000, 8, REMOTE_ATOMIC, "remote atomic", 1);
    present(16'h0066, 64'h1000, 8, LOCAL_READ, "local read on a remote window", 0);

    // Window 7 spans the carry into the high word
    present(16'h0077, 64'h0000_0001_FFFF_FF00, 4096, LOCAL_READ, "across the carry, too long", 0);
    present(16'h0077, 64'h0000_0001_FFFF_FFF0, 256, LOCAL_READ, "across the carry", 1);
    present(16'h0077, 64'h0000_0002_0000_00F0, 16, LOCAL_READ, "end of the carry window", 1);
    present(16'h0077, 64'h0000_0002_0000_00F0, 17, LOCAL_READ, "one over the carry window", 0);
    present(16'h0077, 64'h0000_0000_FFFF_FF00, 1, LOCAL_READ, "high word below", 0);
    drain();
  endtask

  // Back to back: the table changes under accesses in flight
  task automatic table_change();
    $display("directed: a window changes between two accesses");
    set_window(8, 1, 12'h088, LOCAL_READ, 64'h5000, 32'h1000);
    repeat (2) @(posedge clk);
    valid_pct = 100;
    present(16'h0888, 64'h5000, 64, LOCAL_READ, "before the change", 1);
    present(16'h0888, 64'h5000, 64, LOCAL_READ, "after the change", 0);
    change_with_last(8, 1, 12'h088, LOCAL_READ, 64'h5800, 32'h1000);
    present(16'h0888, 64'h5800, 64, LOCAL_READ, "after the change, moved", 1);
    drain();
  endtask

  function automatic logic [63:0] random_base();
    int pick = $urandom_range(99);
    if (pick < 20) return TOP - 64'($urandom_range(8192));
    if (pick < 30) return {32'($urandom_range(3)), 32'hFFFF_FFFF - 32'($urandom_range(8192))};
    if (pick < 40) return 64'($urandom_range(8192));
    return {$urandom, $urandom};
  endfunction

  function automatic logic [31:0] random_length();
    int pick = $urandom_range(99);
    if (pick < 10) return 32'd0;
    if (pick < 60) return 32'($urandom_range(8192));
    if (pick < 70) return 32'hFFFF_FFFF - 32'($urandom_range(8192));
    return $urandom;
  endfunction

  task automatic randomize_table();
    for (int w = 0; w < 16; w++)
      set_window(w, $urandom_range(99) < 85, $urandom_range(3), 5'($urandom), random_base(),
                 random_length());
  endtask

  // Random accesses near the edges of the windows, one a cycle at full rate
  task automatic random_phase(int count, int phase_valid_pct, int change_pct);
    logic [63:0] shadow_base[16];
    logic [31:0] shadow_length[16];
    int shadow_tag[16];
    $display("random: %0d accesses, %0d%% valid cycles, table changes in %0d%% of cycles", count,
             phase_valid_pct, change_pct);
    randomize_table();
    @(posedge clk);
    for (int w = 0; w < 16; w++) begin
      shadow_base[w] = key_base[64*w+:64];
      shadow_length[w] = key_length[32*w+:32];
      shadow_tag[w] = key_tag[12*w+:12];
    end
    valid_pct = phase_valid_pct;
    for (int i = 0; i < count; i++) begin
      int window = $urandom_range(15);
      int tag = ($urandom_range(99) < 85) ? shadow_tag[window] : $urandom_range(3);
      int length = ($urandom_range(99) < 5) ? 0 : $urandom_range(4096, 1);
      int pick = $urandom_range(99);
      logic [63:0] addr;
      if (pick < 30) addr = shadow_base[window] + 64'($urandom_range(16)) - 64'd8;
      else if (pick < 60)
        addr = shadow_base[window] + 64'(shadow_length[window]) - 64'(length) + 64'($urandom_range(
            16
        )) - 64'd8;
      else if (pick < 80) addr = shadow_base[window] + 64'($urandom_range(65535));
      else addr = {$urandom, $urandom};
      present({tag[11:0], window[3:0]}, addr, length, 5'(1 << $urandom_range(4)), "random");
      if ($urandom_range(99) < change_pct) begin
        int changed = $urandom_range(15);
        shadow_base[changed] = random_base();
        shadow_length[changed] = random_length();
        shadow_tag[changed] = $urandom_range(3);
        change_with_last(changed, $urandom_range(99) < 85, shadow_tag[changed], 5'($urandom),
                         shadow_base[changed], shadow_length[changed]);
      end
    end
    drain();
  endtask

  initial begin
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    directed();
    table_change();
    for (int phase = 0; phase < 4; phase++) random_phase(5000, 100 - 20 * phase, 10 * phase);

    checks++;
    if (passes < 100 || fails < 100)
      fail($sformatf("too few of each verdict: %0d passed, %0d failed", passes, fails));
    checks++;
    if (expect_q.size() != 0) fail($sformatf("%0d accesses without a result", expect_q.size()));

    $display("end: %0d accesses passed, %0d failed, %0d checks, %0d errors", passes, fails, checks,
             errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $error("TEST FAILED");
    $finish;
  end

endmodule
