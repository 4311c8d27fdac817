// MEM_ERRORS check at every read, included in tb_top

// The specification does not say how many cycles an error response takes to reach MEM_ERRORS,
// nor when a register write takes effect before its response. An error taken within
// MEM_ERROR_SLACK cycles of a clear or a read may or may not be counted by it, so the expected
// value is a range there.
localparam int MEM_ERROR_SLACK = 32;
localparam int MEM_ERROR_HISTORY = 64;
localparam bit [15:0] MEM_ERRORS_ADDR = 16'(REG_COUNTERS + 4 * CNT_MEM_ERRORS);
localparam longint MEM_ERRORS_MAX = 64'hFFFF_FFFF;

typedef struct {
  bit target;
  bit [3:0] strb;
  int count_before;
  longint unsigned cycle;
} register_access_t;

// Error count of each memory model over the last cycles, zero while its engine is in reset
int mem_error_history[NODES][MEM_ERROR_HISTORY];

// Counts of the memory model that MEM_ERRORS restarts from: errors up to the first were
// cleared, and errors after the second were not
int mem_error_base_low[NODES];
int mem_error_base_high[NODES];
int mem_error_clears[NODES];
string mem_error_unknown[NODES];

// Reads of MEM_ERRORS compared, and the last one
int mem_error_reads[NODES];
int mem_error_reads_skipped[NODES];
string mem_error_last_expected[NODES];

// Register accesses at each engine's port until answered
bit register_aw_open[NODES][$];
bit [3:0] register_w_open[NODES][$];
register_access_t register_b_open[NODES][$];
register_access_t register_r_open[NODES][$];

function automatic int mem_errors_back(int node, int cycles);
  if (net.cycle < cycles) return 0;
  return mem_error_history[node][(net.cycle-cycles)%MEM_ERROR_HISTORY];
endfunction

function automatic bit mem_error_clear_open(int node);
  foreach (register_b_open[node][i]) if (register_b_open[node][i].target) return 1;
  foreach (register_aw_open[node][i]) if (register_aw_open[node][i]) return 1;
  return 0;
endfunction

// Compare one read of MEM_ERRORS with the errors taken since the last reset or clear
function automatic void compare_mem_errors(int node, register_access_t read, bit [31:0] value);
  longint low;
  longint high;
  string  expected;
  if (mem_error_unknown[node] != "" || mem_error_clear_open(node)) begin
    mem_error_reads_skipped[node]++;
    $display("[%0t] MEM_ERRORS read of node %0d not compared: %s", $time, node,
             mem_error_unknown[node] != "" ? mem_error_unknown[node] : "a clear is not answered");
    return;
  end
  low  = longint'(read.count_before) - mem_error_base_high[node];
  high = longint'(mem_errors[node]) - mem_error_base_low[node];
  if (low < 0) low = 0;
  if (low > MEM_ERRORS_MAX) low = MEM_ERRORS_MAX;
  if (high > MEM_ERRORS_MAX) high = MEM_ERRORS_MAX;
  expected = low == high ? $sformatf("%0d", low) : $sformatf("%0d to %0d", low, high);
  check(value >= low && value <= high, $sformatf(
        "node %0d MEM_ERRORS at cycle %0d is %0d, expected %s", node, read.cycle, value, expected));
  $display("[%0t] MEM_ERRORS read of node %0d: %0d, expected %s", $time, node, value, expected);
  mem_error_reads[node]++;
  mem_error_last_expected[node] = expected;
endfunction

// Follow the error count and every access to MEM_ERRORS. Sampling at the falling edge sees the
// memory model's count after the rising edge and the register handshakes of the next one.
always @(negedge clk) begin
  for (int n = 0; n < NODES; n++) begin
    automatic virtual mr_node_if port = vifs[n];
    if (port == null) continue;

    // Restart from zero in reset
    if (port.rst) begin
      for (int c = 0; c < MEM_ERROR_HISTORY; c++) mem_error_history[n][c] = 0;
      mem_error_base_low[n] = 0;
      mem_error_base_high[n] = 0;
      mem_error_clears[n] = 0;
      mem_error_unknown[n] = "";
      register_aw_open[n].delete();
      register_w_open[n].delete();
      register_b_open[n].delete();
      register_r_open[n].delete();
      continue;
    end
    mem_error_history[n][net.cycle%MEM_ERROR_HISTORY] = mem_errors[n];

    // Pair address and data of each write
    if (port.awvalid && port.awready)
      register_aw_open[n].push_back(port.awaddr[15:2] == MEM_ERRORS_ADDR[15:2]);
    if (port.wvalid && port.wready) register_w_open[n].push_back(port.wstrb);
    while (register_aw_open[n].size() > 0 && register_w_open[n].size() > 0) begin
      automatic register_access_t write;
      write.target = register_aw_open[n].pop_front();
      write.strb = register_w_open[n].pop_front();
      write.count_before = mem_errors_back(n, MEM_ERROR_SLACK);
      write.cycle = net.cycle;
      register_b_open[n].push_back(write);
    end

    // Move the base once a clear is answered
    if (port.bvalid && port.bready && register_b_open[n].size() > 0) begin
      automatic register_access_t write = register_b_open[n].pop_front();
      if (write.target && write.strb == 0)
        mem_error_unknown[n] = $sformatf(
            "MEM_ERRORS was written with no byte strobe at cycle %0d", write.cycle
        );
      else if (write.target) begin
        mem_error_base_low[n]  = write.count_before;
        mem_error_base_high[n] = mem_errors[n];
        mem_error_clears[n]++;
      end
    end

    // Compare every read of MEM_ERRORS
    if (port.arvalid && port.arready) begin
      automatic register_access_t read;
      read.target = port.araddr[15:2] == MEM_ERRORS_ADDR[15:2];
      read.count_before = mem_errors_back(n, MEM_ERROR_SLACK);
      read.cycle = net.cycle;
      register_r_open[n].push_back(read);
    end
    if (port.rvalid && port.rready && register_r_open[n].size() > 0) begin
      automatic register_access_t read = register_r_open[n].pop_front();
      if (read.target) compare_mem_errors(n, read, port.rdata);
    end
  end
end

// Read MEM_ERRORS of every engine at the end of a test, and report the comparison
task automatic check_mem_errors_at_end();
  for (int n = 0; n < NODES; n++) begin
    bit [31:0] value;
    int compared = mem_error_reads[n];
    int skipped = mem_error_reads_skipped[n];

    // Give up where the end state leaves the count open
    if (vifs[n].rst) begin
      $display("[%0t] MEM_ERRORS check of node %0d not made: the engine is held in reset", $time,
               n);
      continue;
    end

    hosts[n].read_reg(MEM_ERRORS_ADDR, value);
    if (mem_error_reads_skipped[n] > skipped) begin
      $display("[%0t] MEM_ERRORS check of node %0d not made: the read at the end was not compared",
               $time, n);
      continue;
    end
    check(mem_error_reads[n] == compared + 1, $sformatf(
          "node %0d MEM_ERRORS read at the end seen at the port", n));
    $display("[%0t] MEM_ERRORS of node %0d at the end: expected %s, read %0d", $time, n,
             mem_error_last_expected[n], value);
    $display("[%0t] node %0d: %0d memory errors since reset, %0d clears, %0d reads compared",
             $time, n, mem_errors[n], mem_error_clears[n], mem_error_reads[n]);
  end
endtask
