// Per-engine bench signals
interface mr_node_if (
    input logic clk
);
  logic        rst;

  logic [15:0] awaddr;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [15:0] araddr;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;

  logic        irq;

  // Drive the bench's inputs one at a time. The bench writes them through these functions
  // rather than through the virtual interface, because Verilator keeps one pending nonblocking
  // write per statement, and the write of one engine's host was lost when another host ran the
  // same statement in the same step.
  function automatic void drive_rst(logic value);
    rst <= value;
  endfunction

  function automatic void drive_awaddr(logic [15:0] value);
    awaddr <= value;
  endfunction

  function automatic void drive_awvalid(logic value);
    awvalid <= value;
  endfunction

  function automatic void drive_wdata(logic [31:0] value);
    wdata <= value;
  endfunction

  function automatic void drive_wstrb(logic [3:0] value);
    wstrb <= value;
  endfunction

  function automatic void drive_wvalid(logic value);
    wvalid <= value;
  endfunction

  function automatic void drive_bready(logic value);
    bready <= value;
  endfunction

  function automatic void drive_araddr(logic [15:0] value);
    araddr <= value;
  endfunction

  function automatic void drive_arvalid(logic value);
    arvalid <= value;
  endfunction

  function automatic void drive_rready(logic value);
    rready <= value;
  endfunction
endinterface
