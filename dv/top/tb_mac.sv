// 200 Gb/s MAC model, one per engine
module tb_mac #(
    parameter int NODE = 0
) (
    input  logic         clk,
    input  logic         rst,
    input  logic [511:0] tx_tdata,
    input  logic [ 63:0] tx_tkeep,
    input  logic         tx_tvalid,
    output logic         tx_tready,
    input  logic         tx_tlast,
    output logic [511:0] rx_tdata,
    output logic [ 63:0] rx_tkeep,
    output logic         rx_tvalid,
    input  logic         rx_tready,
    output logic         rx_tlast,
    output logic         rx_tuser
);
  import mr_tb_pkg::*;

  // Line rate in thousandths of a byte per 575 MHz cycle, and the preamble, FCS and gap
  localparam int RATE_MILLI = 43478;
  localparam int OVERHEAD = 8 + 4 + 12;
  localparam int CREDIT_CAP = 64 * 1000;

  frame tx_frame;
  bit   tx_in_frame;
  int   tx_credit;

  frame rx_frame;
  int   rx_offset;
  int   rx_credit;

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // TX side
  always @(posedge clk) begin
    if (tx_credit < CREDIT_CAP) tx_credit += RATE_MILLI;
    if (mac_tx_unpaced[NODE]) tx_credit = CREDIT_CAP;
    if (rst) begin
      if (tx_in_frame) net.cut_frames[NODE]++;
      tx_in_frame = 0;
      tx_tready <= 0;
    end else begin
      if (tx_tvalid && tx_tready) begin
        automatic int count = 0;
        automatic bit contiguous = 1;
        for (int i = 0; i < 64; i++) begin
          if (tx_tkeep[i]) begin
            if (i != count) contiguous = 0;
            count++;
          end
        end
        check(contiguous && count > 0, $sformatf(
              "node %0d TX tkeep %h contiguous from bit 0", NODE, tx_tkeep));
        check(tx_tlast || count == 64, $sformatf(
              "node %0d TX tkeep all ones before the last beat", NODE));
        if (!tx_in_frame) begin
          tx_frame = new();
          tx_frame.src_node = NODE;
          tx_frame.t_first = net.cycle;
          tx_in_frame = 1;
          tx_credit -= OVERHEAD * 1000;
        end
        begin
          automatic int base = tx_frame.b.size();
          tx_frame.b = new[base + count] (tx_frame.b);
          for (int i = 0; i < count; i++) tx_frame.b[base+i] = tx_tdata[i*8+:8];
        end
        tx_credit -= count * 1000;
        check(tx_frame.b.size() <= MAX_FRAME + 64, $sformatf("node %0d TX frame without TLAST", NODE
              ));
        if (tx_tlast) begin
          tx_frame.t_last = net.cycle;
          tx_in_frame = 0;
          net.on_tx(NODE, tx_frame);
        end
      end
      tx_tready <= (tx_credit > 0 || mac_tx_unpaced[NODE]) && chance(mac_tx_ready_pct[NODE]);
    end
  end

  // A frame streams without gaps once its first beat is presented
  always @(posedge clk) begin
    if (!rst && tx_in_frame) check(tx_tvalid, $sformatf("node %0d TX frame has a gap", NODE));
  end

  // RX side; a frame cut by reset is lost, a waiting one stays
  always @(posedge clk) begin
    if (rx_credit < CREDIT_CAP) rx_credit += RATE_MILLI;
    if (rst && rx_frame != null && rx_offset > 0) begin
      rx_frame = null;
      rx_tvalid <= 0;
    end else begin
      automatic bit advance = 0;
      if (rx_tvalid && rx_tready && !rst) begin
        rx_offset += 64;
        if (rx_offset >= rx_frame.b.size()) begin
          automatic int rx_type = rx_frame.frame_type();
          net.rx_delivered[NODE]++;
          peer_sessions.received(NODE, rx_frame, net.cycle);
          if (rx_frame.b.size() >= 64 && rx_type >= FT_REQ && rx_type <= FT_ACK) begin
            net.rx_typed[NODE][rx_type]++;
            net.rx_bytes[NODE][rx_type] += rx_frame.b.size();
            if (rx_frame.b[43] & 1) net.rx_throttled[NODE]++;
          end
          rx_frame = null;
        end
        advance = 1;
      end
      if (!rx_tvalid || advance) begin
        rx_tvalid <= 0;
        if (rx_frame == null && net.rx_queue[NODE].size() > 0 && rx_credit > 0 && !mac_rx_gate[NODE]) begin
          rx_frame  = net.rx_queue[NODE].pop_front();
          if (!rx_frame.switched)
            net.note_fault($sformatf("a frame is fed to node %0d past the switch", NODE));
          rx_offset = 0;
          rx_credit -= (rx_frame.b.size() + OVERHEAD) * 1000;
        end
        if (rx_frame != null && (rx_offset == 0 || chance(mac_rx_valid_pct[NODE]))) begin
          automatic int count = rx_frame.b.size() - rx_offset;
          if (count > 64) count = 64;
          for (int i = 0; i < 64; i++)
          rx_tdata[i*8+:8] <= (i < count) ? rx_frame.b[rx_offset+i] : 8'h00;
          rx_tkeep  <= (count == 64) ? {64{1'b1}} : ((64'd1 << count) - 1);
          rx_tlast  <= (rx_offset + count >= rx_frame.b.size());
          rx_tuser  <= rx_frame.bad_fcs && (rx_offset + count >= rx_frame.b.size());
          rx_tvalid <= 1;
        end
      end
    end
  end

  initial begin
    tx_in_frame = 0;
    tx_credit = 0;
    rx_credit = 0;
    rx_frame = null;
    rx_tvalid = 0;
    rx_tdata = 0;
    rx_tkeep = 0;
    rx_tlast = 0;
    rx_tuser = 0;
    tx_tready = 0;
  end
endmodule
