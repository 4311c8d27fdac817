// Responder unit testbench

module tb_responder;

  localparam int DATA_W = 512;
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int SLOT_W = 10;
  localparam int NUM_PEERS = 32;
  localparam int MTU = 4096;
  localparam int WATCHDOG_CYCLES = 400000;

  localparam bit [3:0] OP_PUT = 4'd1;
  localparam bit [3:0] OP_GET = 4'd2;
  localparam bit [3:0] OP_FADD = 4'd3;
  localparam bit [3:0] OP_CAS = 4'd4;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;

  // DUT ports
  logic                 s_req_valid;
  logic                 s_req_ready;
  logic [          7:0] s_req_src;
  logic [         23:0] s_req_psn;
  logic [          6:0] s_req_records;
  logic [         12:0] s_req_bytes;
  logic                 s_req_dup;
  logic                 s_req_body_valid;
  logic                 s_req_body_ready;
  logic [   DATA_W-1:0] s_req_body_data;
  logic                 s_req_body_last;
  logic                 m_wr_awvalid;
  logic                 m_wr_awready;
  logic [         63:0] m_wr_awaddr;
  logic [          7:0] m_wr_awlen;
  logic [          7:0] m_wr_awid;
  logic                 m_wr_wvalid;
  logic                 m_wr_wready;
  logic [   DATA_W-1:0] m_wr_wdata;
  logic [ DATA_W/8-1:0] m_wr_wstrb;
  logic                 m_wr_wlast;
  logic                 m_wr_bvalid;
  logic                 m_wr_bready;
  logic [          7:0] m_wr_bid;
  logic [          1:0] m_wr_bresp;
  logic                 cmp_valid;
  logic [          7:0] cmp_src;
  logic [         23:0] cmp_psn;
  logic                 ack_req_valid;
  logic [          7:0] ack_req_peer;
  logic                 m_desc_valid;
  logic                 m_desc_ready;
  logic [          7:0] m_desc_src;
  logic                 m_desc_dup;
  logic [          3:0] m_desc_opcode;
  logic [   SLOT_W-1:0] m_desc_slot;
  logic [         15:0] m_desc_aseq;
  logic [         63:0] m_desc_raddr;
  logic [         12:0] m_desc_length;
  logic [         15:0] m_desc_rkey;
  logic                 m_job_valid;
  logic                 m_job_ready;
  logic [          7:0] m_job_peer;
  logic [         23:0] m_job_psn;
  logic [          6:0] m_job_records;
  logic                 m_job_dup;
  logic                 m_atom_valid;
  logic                 m_atom_ready;
  logic [          4:0] m_atom_tag;
  logic [          7:0] m_atom_src;
  logic                 m_atom_cas;
  logic [         15:0] m_atom_aseq;
  logic [         63:0] m_atom_raddr;
  logic [         63:0] m_atom_operand_a;
  logic [         63:0] m_atom_operand_b;
  logic [         31:0] atom_frame_busy;
  logic [NUM_PEERS-1:0] peer_req_busy;
  logic                 responder_idle;
  logic                 cnt_dup_no_space;

  mr_responder #(
      .DATA_W(DATA_W),
      .NUM_PEERS(NUM_PEERS),
      .SLOT_W(SLOT_W)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_src(s_req_src),
      .s_req_psn(s_req_psn),
      .s_req_records(s_req_records),
      .s_req_bytes(s_req_bytes),
      .s_req_dup(s_req_dup),
      .s_req_body_valid(s_req_body_valid),
      .s_req_body_ready(s_req_body_ready),
      .s_req_body_data(s_req_body_data),
      .s_req_body_last(s_req_body_last),
      .m_wr_awvalid(m_wr_awvalid),
      .m_wr_awready(m_wr_awready),
      .m_wr_awaddr(m_wr_awaddr),
      .m_wr_awlen(m_wr_awlen),
      .m_wr_awid(m_wr_awid),
      .m_wr_wvalid(m_wr_wvalid),
      .m_wr_wready(m_wr_wready),
      .m_wr_wdata(m_wr_wdata),
      .m_wr_wstrb(m_wr_wstrb),
      .m_wr_wlast(m_wr_wlast),
      .m_wr_bvalid(m_wr_bvalid),
      .m_wr_bready(m_wr_bready),
      .m_wr_bid(m_wr_bid),
      .m_wr_bresp(m_wr_bresp),
      .cmp_valid(cmp_valid),
      .cmp_src(cmp_src),
      .cmp_psn(cmp_psn),
      .ack_req_valid(ack_req_valid),
      .ack_req_peer(ack_req_peer),
      .m_desc_valid(m_desc_valid),
      .m_desc_ready(m_desc_ready),
      .m_desc_src(m_desc_src),
      .m_desc_dup(m_desc_dup),
      .m_desc_opcode(m_desc_opcode),
      .m_desc_slot(m_desc_slot),
      .m_desc_aseq(m_desc_aseq),
      .m_desc_raddr(m_desc_raddr),
      .m_desc_length(m_desc_length),
      .m_desc_rkey(m_desc_rkey),
      .m_job_valid(m_job_valid),
      .m_job_ready(m_job_ready),
      .m_job_peer(m_job_peer),
      .m_job_psn(m_job_psn),
      .m_job_records(m_job_records),
      .m_job_dup(m_job_dup),
      .m_atom_valid(m_atom_valid),
      .m_atom_ready(m_atom_ready),
      .m_atom_tag(m_atom_tag),
      .m_atom_src(m_atom_src),
      .m_atom_cas(m_atom_cas),
      .m_atom_aseq(m_atom_aseq),
      .m_atom_raddr(m_atom_raddr),
      .m_atom_operand_a(m_atom_operand_a),
      .m_atom_operand_b(m_atom_operand_b),
      .atom_frame_busy(atom_frame_busy),
      .peer_req_busy(peer_req_busy),
      .responder_idle(responder_idle),
      .cnt_dup_no_space(cnt_dup_no_space)
  );

  // ------------------------------------------------------------------
  // Reference model of frames and records
  // ------------------------------------------------------------------
  class Record;
    bit [3:0] opcode;
    int length;
    bit [63:0] raddr;
    bit [15:0] rkey;
    bit [15:0] slot;
    bit [15:0] aseq;
    byte data[$];

    function int data_chunks();
      if (opcode == OP_PUT) return (length + 15) / 16;
      if (opcode == OP_FADD || opcode == OP_CAS) return 1;
      return 0;
    endfunction
  endclass

  class Frame;
    int src;
    int psn;
    bit dup;
    Record recs[$];
    byte body[$];
    int gets;
    int desc_mark;
    int atoms_pending;

    function void build_body();
      body.delete();
      gets = 0;
      foreach (recs[i]) begin
        automatic Record r = recs[i];
        automatic bit [15:0] oplen = {r.opcode, 12'(r.length - 1)};
        body.push_back(oplen[15:8]);
        body.push_back(oplen[7:0]);
        body.push_back(r.rkey[15:8]);
        body.push_back(r.rkey[7:0]);
        body.push_back(r.slot[15:8]);
        body.push_back(r.slot[7:0]);
        body.push_back(r.aseq[15:8]);
        body.push_back(r.aseq[7:0]);
        for (int b = 7; b >= 0; b--) body.push_back(r.raddr[b*8+:8]);
        if (r.opcode == OP_PUT) begin
          foreach (r.data[k]) body.push_back(r.data[k]);
          while (body.size() % 16 != 0) body.push_back(8'h00);
        end else if (r.opcode != OP_GET) begin
          if (r.data.size() != 16) for (int k = 0; k < 16; k++) r.data.push_back(8'($urandom));
          foreach (r.data[k]) body.push_back(r.data[k]);
        end
        if (r.opcode != OP_PUT) gets++;
      end
    endfunction
  endclass

  // Expected traffic
  Frame sent_frames[$];
  Frame exp_cmp[$];
  Frame exp_ack[$];
  Frame exp_job[$];
  Record exp_desc[$];
  Frame exp_desc_frame[$];
  Record exp_atom[$];
  Frame exp_atom_frame[$];
  byte exp_mem[longint];
  byte mem[longint];
  byte committed[longint];

  int checks = 0;
  int errors = 0;
  int next_region = 0;
  int psn_of_src[NUM_PEERS];
  int descs_taken = 0;
  int descs_pushed = 0;
  int w_beats = 0;
  int w_beats_expected = 0;
  bit stress = 1'b1;
  bit job_hold = 1'b0;
  int b_latency_max = 60;
  longint cycle = 0;
  int accept_wait = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  function automatic int pick_length();
    int sel = $urandom_range(0, 9);
    case (sel)
      0: return $urandom_range(1, 16);
      1: return 64;
      2: return $urandom_range(60, 70);
      3: return $urandom_range(4090, 4096);
      4: return $urandom_range(1, 256);
      default: return $urandom_range(1, 4096);
    endcase
  endfunction

  // Each PUT gets its own 16 KB region, so completion can check its bytes
  function automatic bit [63:0] pick_address(int length);
    bit [63:0] base;
    int sel = $urandom_range(0, 15);
    next_region++;
    base = 64'h0000_0001_0000_0000 + 64'(next_region) * 64'h4000;
    if (sel == 0) base = {20'(next_region), 32'hFFFF_FFFF, 12'h000} - 64'h1000;
    if (sel == 1) return base + 64'h1000 - 64'($urandom_range(1, length));
    return base + 64'($urandom_range(0, 8191));
  endfunction

  function automatic Record make_record(bit [3:0] opcode, int length);
    Record r = new();
    r.opcode = opcode;
    r.length = length;
    r.rkey   = 16'($urandom);
    r.slot   = (opcode == OP_PUT) ? 16'd0 : 16'($urandom_range(0, (1 << SLOT_W) - 1));
    r.aseq   = (opcode == OP_FADD || opcode == OP_CAS) ? 16'($urandom) : 16'd0;
    r.raddr  = pick_address(length);
    if (opcode == OP_PUT) for (int k = 0; k < length; k++) r.data.push_back(8'($urandom));
    return r;
  endfunction

  function automatic Frame make_frame(int src, int mix);
    Frame f = new();
    int   budget = MTU;
    int   resp_budget = MTU;
    int   want = (mix == 2) ? 64 : $urandom_range(1, 12);
    f.src = src;
    f.psn = psn_of_src[src];
    psn_of_src[src] = (psn_of_src[src] + 1) % (1 << 24);
    f.dup = 1'b0;
    while (f.recs.size() < want) begin
      int sel = $urandom_range(0, 9);
      bit [3:0] op = (sel < 6) ? OP_PUT : (sel < 9) ? OP_GET : (sel[0] ? OP_FADD : OP_CAS);
      int len = (op == OP_FADD || op == OP_CAS) ? 8 : pick_length();
      if (mix == 1) op = OP_PUT;
      if (mix == 2) begin
        op  = OP_PUT;
        len = 64;
      end
      if (op == OP_PUT && ((len + 15) / 16) * 16 > budget) break;
      if (op == OP_GET && ((len + 15) / 16) * 16 > resp_budget) break;
      if ((op == OP_FADD || op == OP_CAS) && (budget < 16 || resp_budget < 16)) break;
      if (op == OP_PUT) budget -= ((len + 15) / 16) * 16;
      else if (op == OP_GET) resp_budget -= ((len + 15) / 16) * 16;
      else begin
        budget -= 16;
        resp_budget -= 16;
      end
      f.recs.push_back(make_record(op, len));
      if (mix == 2)
        f.recs[$].raddr = 64'h0000_0002_0000_0000 + 64'(next_region) * 64'h100 + 64'($urandom_range(
            1, 63
        ));
    end
    if (f.recs.size() == 0) f.recs.push_back(make_record(OP_GET, 8));
    f.build_body();
    return f;
  endfunction

  // A duplicate repeats the headers of an earlier frame with new payload
  function automatic Frame make_dup(Frame orig);
    Frame f = new();
    f.src = orig.src;
    f.psn = orig.psn;
    f.dup = 1'b1;
    foreach (orig.recs[i]) begin
      Record r = new();
      r.opcode = orig.recs[i].opcode;
      r.length = orig.recs[i].length;
      r.raddr  = orig.recs[i].raddr;
      r.rkey   = orig.recs[i].rkey;
      r.slot   = orig.recs[i].slot;
      r.aseq   = orig.recs[i].aseq;
      if (r.opcode == OP_PUT) for (int k = 0; k < r.length; k++) r.data.push_back(8'($urandom));
      f.recs.push_back(r);
    end
    f.build_body();
    return f;
  endfunction

  // Record what the frame must cause once it is handed over
  function automatic void expect_frame(Frame f);
    foreach (f.recs[i]) begin
      Record r = f.recs[i];
      if (r.opcode != OP_PUT) begin
        exp_desc.push_back(r);
        exp_desc_frame.push_back(f);
        descs_pushed++;
      end
      if ((r.opcode == OP_FADD || r.opcode == OP_CAS) && !f.dup) begin
        exp_atom.push_back(r);
        exp_atom_frame.push_back(f);
      end
      if (r.opcode == OP_PUT && !f.dup) begin
        for (int k = 0; k < r.length; k++) exp_mem[longint'(r.raddr+64'(k))] = r.data[k];
        w_beats_expected += (int'(r.raddr[5:0]) + r.length + 63) / 64;
      end
    end
    f.desc_mark = descs_pushed;
    exp_cmp.push_back(f);
  endfunction

  // ------------------------------------------------------------------
  // Frame driver
  // ------------------------------------------------------------------
  task automatic send_frame(Frame f);
    int beats = (f.body.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    expect_frame(f);
    s_req_valid <= 1'b1;
    s_req_src <= 8'(f.src);
    s_req_psn <= 24'(f.psn);
    s_req_records <= 7'(f.recs.size());
    s_req_bytes <= 13'(f.body.size());
    s_req_dup <= f.dup;
    accept_wait = 0;
    do begin
      @(posedge clk);
      accept_wait++;
    end while (!s_req_ready);
    s_req_valid <= 1'b0;
    for (int b = 0; b < beats; b++) begin
      automatic logic [DATA_W-1:0] beat = '0;
      for (int k = 0; k < BEAT_BYTES; k++) begin
        if (b * BEAT_BYTES + k < f.body.size()) beat[k*8+:8] = f.body[b*BEAT_BYTES+k];
      end
      while (stress && $urandom_range(
          0, 3
      ) == 0) begin
        s_req_body_valid <= 1'b0;
        @(posedge clk);
      end
      s_req_body_valid <= 1'b1;
      s_req_body_data  <= beat;
      s_req_body_last  <= (b == beats - 1);
      do @(posedge clk); while (!s_req_body_ready);
    end
    s_req_body_valid <= 1'b0;
  endtask

  // ------------------------------------------------------------------
  // AXI write slave model
  // ------------------------------------------------------------------
  typedef struct {
    longint addr;
    int len;
    int id;
  } aw_t;

  typedef struct {
    int id;
    longint ready_at;
    longint addrs[$];
    byte values[$];
  } burst_t;

  aw_t aw_q[$];
  burst_t b_pending[$];
  burst_t cur_burst;
  int w_index = 0;
  bit burst_open = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      aw_q.delete();
      burst_open = 1'b0;
    end else begin
      if (m_wr_awvalid && m_wr_awready) begin
        aw_t a;
        a.addr = longint'(m_wr_awaddr);
        a.len  = int'(m_wr_awlen);
        a.id   = int'(m_wr_awid);
        check(m_wr_awaddr[5:0] == 0, "AW address is beat aligned");
        check(m_wr_awlen <= 63, "AW length at most 64 beats");
        check(int'(m_wr_awaddr[11:0]) + (a.len + 1) * BEAT_BYTES <= 4096,
              "AW burst stays within 4 KB");
        aw_q.push_back(a);
      end
      if (m_wr_wvalid && m_wr_wready) begin
        aw_t a;
        w_beats++;
        if (aw_q.size() == 0) begin
          check(1'b0, "W beat with an AW in front");
        end else begin
          a = aw_q[0];
          if (!burst_open) begin
            cur_burst.id = a.id;
            cur_burst.addrs.delete();
            cur_burst.values.delete();
            burst_open = 1'b1;
            w_index = 0;
          end
          for (int k = 0; k < BEAT_BYTES; k++) begin
            if (m_wr_wstrb[k]) begin
              automatic longint ad = a.addr + longint'(w_index * BEAT_BYTES + k);
              mem[ad] = m_wr_wdata[k*8+:8];
              cur_burst.addrs.push_back(ad);
              cur_burst.values.push_back(m_wr_wdata[k*8+:8]);
            end
          end
          check(m_wr_wlast == (w_index == a.len), "WLAST on the last beat of the burst");
          w_index++;
          if (w_index == a.len + 1) begin
            cur_burst.ready_at = cycle + $urandom_range(1, b_latency_max);
            b_pending.push_back(cur_burst);
            void'(aw_q.pop_front());
            burst_open = 1'b0;
          end
        end
      end
    end
  end

  // B responses out of order between IDs, in order within one ID
  int b_sel;
  always @(posedge clk) begin
    if (rst) begin
      m_wr_bvalid <= 1'b0;
      b_pending.delete();
    end else begin
      if (m_wr_bvalid && m_wr_bready) begin
        automatic burst_t done_burst = b_pending[b_sel];
        foreach (done_burst.addrs[k]) committed[done_burst.addrs[k]] = done_burst.values[k];
        b_pending.delete(b_sel);
        m_wr_bvalid <= 1'b0;
      end else if (!m_wr_bvalid) begin
        automatic int found = -1;
        for (int i = 0; i < b_pending.size() && found < 0; i++) begin
          automatic bit older_same_id = 1'b0;
          for (int j = 0; j < i; j++) if (b_pending[j].id == b_pending[i].id) older_same_id = 1'b1;
          if (!older_same_id && b_pending[i].ready_at <= cycle && (!stress || $urandom_range(0, 1)))
            found = i;
        end
        if (found >= 0) begin
          b_sel = found;
          m_wr_bvalid <= 1'b1;
          m_wr_bid <= 8'(b_pending[found].id);
          m_wr_bresp <= 2'b00;
        end
      end
    end
  end

  // ------------------------------------------------------------------
  // Atomic unit model: takes atomics and finishes them after a random delay
  // ------------------------------------------------------------------
  typedef struct {
    int tag;
    Frame frame;
    longint ready_at;
  } atom_t;

  atom_t atom_pending[$];
  int atom_tag_count[32];

  always @(posedge clk) begin
    if (rst) begin
      atom_pending.delete();
      foreach (atom_tag_count[t]) atom_tag_count[t] = 0;
    end else begin
      if (m_atom_valid && m_atom_ready) begin
        if (exp_atom.size() == 0) begin
          check(1'b0, "atomic with no FADD or CAS record of an original frame");
        end else begin
          automatic Record r = exp_atom.pop_front();
          automatic Frame f = exp_atom_frame.pop_front();
          automatic atom_t a;
          automatic bit [63:0] opa;
          automatic bit [63:0] opb;
          for (int k = 0; k < 8; k++) begin
            opa[(7-k)*8+:8] = r.data[k];
            opb[(7-k)*8+:8] = r.data[8+k];
          end
          check(
              m_atom_src == 8'(f.src) && m_atom_cas == (r.opcode == OP_CAS) &&
                    m_atom_aseq == r.aseq && m_atom_raddr == r.raddr &&
                    m_atom_operand_a == opa && m_atom_operand_b == opb,
              "atomic fields");
          a.tag = int'(m_atom_tag);
          a.frame = f;
          a.ready_at = cycle + $urandom_range(1, stress ? 80 : 4);
          atom_pending.push_back(a);
          atom_tag_count[a.tag]++;
          f.atoms_pending++;
        end
      end
      if (atom_pending.size() != 0) begin
        automatic int pick = $urandom_range(0, atom_pending.size() - 1);
        if (atom_pending[pick].ready_at <= cycle) begin
          atom_tag_count[atom_pending[pick].tag]--;
          atom_pending[pick].frame.atoms_pending--;
          atom_pending.delete(pick);
        end
      end
      for (int t = 0; t < 32; t++) atom_frame_busy[t] <= (atom_tag_count[t] != 0);
    end
  end

  // Ready signals
  always @(posedge clk) begin
    m_atom_ready <= !stress || ($urandom_range(0, 2) != 0);
    m_wr_awready <= !stress || ($urandom_range(0, 3) != 0);
    m_wr_wready  <= !stress || ($urandom_range(0, 4) != 0);
    m_desc_ready <= !stress || ($urandom_range(0, 2) != 0);
    m_job_ready  <= !job_hold && (!stress || ($urandom_range(0, 2) != 0));
  end

  // ------------------------------------------------------------------
  // Monitors
  // ------------------------------------------------------------------
  int completed = 0;
  int records_done = 0;

  always @(posedge clk) begin
    if (!rst) begin
      // A duplicate completes in order but reports no completion to the window
      while (exp_cmp.size() != 0 && exp_cmp[0].dup) begin
        automatic Frame d = exp_cmp.pop_front();
        if (d.gets == 0) exp_ack.push_back(d);
        else exp_job.push_back(d);
        completed++;
        records_done += d.recs.size();
      end
      if (cmp_valid) begin
        if (exp_cmp.size() == 0) begin
          check(1'b0, "completion with no frame outstanding");
        end else begin
          automatic Frame f = exp_cmp.pop_front();
          check(cmp_src == 8'(f.src) && cmp_psn == 24'(f.psn), $sformatf(
                "completion order: got src %0d psn %0d, want src %0d psn %0d",
                cmp_src,
                cmp_psn,
                f.src,
                f.psn
                ));
          check(f.atoms_pending == 0, "frame completes after its atomics");
          // Every PUT byte of an original frame has its B response by now
          if (!f.dup) begin
            automatic int missing = 0;
            foreach (f.recs[i]) begin
              if (f.recs[i].opcode == OP_PUT) begin
                for (int k = 0; k < f.recs[i].length; k++) begin
                  automatic longint ad = longint'(f.recs[i].raddr + 64'(k));
                  if (!committed.exists(ad) || committed[ad] != f.recs[i].data[k]) missing++;
                end
              end
            end
            check(missing == 0, $sformatf(
                  "frame psn %0d completed with %0d bytes not written", f.psn, missing));
          end
          if (f.gets == 0) exp_ack.push_back(f);
          else exp_job.push_back(f);
          completed++;
          records_done += f.recs.size();
        end
      end
      if (ack_req_valid) begin
        if (exp_ack.size() == 0) begin
          check(1'b0, "ACK request with no PUT-only frame completed");
        end else begin
          automatic Frame f = exp_ack.pop_front();
          check(ack_req_peer == 8'(f.src), "ACK request peer");
        end
      end
      if (m_job_valid && m_job_ready) begin
        if (exp_job.size() == 0) begin
          check(1'b0, "job with no GET frame completed");
        end else begin
          automatic Frame f = exp_job.pop_front();
          check(
              m_job_peer == 8'(f.src) && m_job_psn == 24'(f.psn) &&
                    m_job_records == 7'(f.gets) && m_job_dup == f.dup,
              $sformatf(
              "job fields: got %0d/%0d/%0d/%0d want %0d/%0d/%0d/%0d",
              m_job_peer,
              m_job_psn,
              m_job_records,
              m_job_dup,
              f.src,
              f.psn,
              f.gets,
              f.dup
              ));
          check(descs_taken >= f.desc_mark, "job after every descriptor of its frame");
        end
      end
      if (m_desc_valid && m_desc_ready) begin
        if (exp_desc.size() == 0) begin
          check(1'b0, "descriptor with no GET record sent");
        end else begin
          automatic Record r = exp_desc.pop_front();
          automatic Frame  f = exp_desc_frame.pop_front();
          check(
              m_desc_src == 8'(f.src) && m_desc_dup == f.dup && m_desc_opcode == r.opcode &&
                    m_desc_slot == SLOT_W'(r.slot) && m_desc_aseq == r.aseq &&
                    m_desc_raddr == r.raddr && m_desc_length == 13'(r.length) &&
                    m_desc_rkey == r.rkey,
              "descriptor fields");
        end
        descs_taken++;
      end
    end
  end

  // Frames of each peer from the request port until their job or ACK request leaves, and the
  // frame offered on it. The busy vector shows them one cycle late, and a change of the count
  // two cycles late, because both are registered.
  int frames_in[NUM_PEERS];
  bit [NUM_PEERS-1:0] held_expected;
  int busy_checks = 0;

  always @(posedge clk) begin
    if (rst) begin
      foreach (frames_in[p]) frames_in[p] = 0;
      held_expected = '0;
    end else begin
      checks++;
      busy_checks++;
      if (peer_req_busy != held_expected) begin
        errors++;
        $error("cycle %0d: peer busy %h, expected %h", cycle, peer_req_busy, held_expected);
      end
      foreach (frames_in[p])
      held_expected[p] = (frames_in[p] != 0) || (s_req_valid && s_req_src == 8'(p));
      if (s_req_valid && s_req_ready) frames_in[s_req_src]++;
      if (ack_req_valid) frames_in[ack_req_peer]--;
      if (m_job_valid && m_job_ready) frames_in[m_job_peer]--;
    end
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
  end

  task automatic wait_drained();
    int guard = 0;
    while ((exp_cmp.size() != 0 || b_pending.size() != 0 || exp_job.size() != 0 ||
            atom_pending.size() != 0 ||
            !responder_idle) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 100000, "responder drains");
  endtask

  // Wait until every frame sent has completed and only its job is left at the held job port
  task automatic wait_drained_to_jobs();
    int guard = 0;
    while ((exp_cmp.size() != 0 || b_pending.size() != 0 || atom_pending.size() != 0 ||
            !m_job_valid) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 100000, "frames complete up to the job port");
  endtask

  task automatic compare_memory();
    int bad = 0;
    foreach (exp_mem[a]) if (!mem.exists(a) || mem[a] != exp_mem[a]) bad++;
    check(bad == 0, $sformatf("%0d memory bytes differ from the model", bad));
    check(mem.size() == exp_mem.size(), $sformatf(
          "bytes written %0d, expected %0d", mem.size(), exp_mem.size()));
    check(w_beats == w_beats_expected, $sformatf(
          "W beats %0d, expected %0d", w_beats, w_beats_expected));
    check(
        exp_desc.size() == 0 && exp_ack.size() == 0 && exp_job.size() == 0 && exp_atom.size() == 0,
        "every descriptor, ACK request, job and atomic seen");
    $display("memory: %0d bytes compared", exp_mem.size());
  endtask

  // Frames in flight at a reset are lost, and so is the memory image
  task automatic clear_model();
    exp_cmp.delete();
    exp_ack.delete();
    exp_job.delete();
    exp_desc.delete();
    exp_desc_frame.delete();
    exp_atom.delete();
    exp_atom_frame.delete();
    exp_mem.delete();
    mem.delete();
    committed.delete();
    descs_taken = 0;
    descs_pushed = 0;
    w_beats = 0;
    w_beats_expected = 0;
  endtask

  // ------------------------------------------------------------------
  // Test sequence
  // ------------------------------------------------------------------
  initial begin
    Frame f;
    int frames;
    longint start_cycle;
    int start_records;
    real rate;
    frames = 160;
    void'($value$plusargs("frames=%d", frames));
    s_req_valid = 1'b0;
    s_req_body_valid = 1'b0;
    s_req_src = '0;
    s_req_psn = '0;
    s_req_records = '0;
    s_req_bytes = '0;
    s_req_dup = 1'b0;
    s_req_body_data = '0;
    s_req_body_last = 1'b0;
    m_wr_bvalid = 1'b0;
    m_wr_bid = '0;
    m_wr_bresp = '0;
    atom_frame_busy = '0;
    foreach (psn_of_src[s]) psn_of_src[s] = $urandom_range(0, (1 << 24) - 1);
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (2) @(posedge clk);

    // Random mix with duplicates under backpressure
    $display("phase 1: %0d random frames with PUT, GET, atomics and duplicates", frames);
    for (int n = 0; n < frames; n++) begin
      if (sent_frames.size() > 0 && $urandom_range(0, 6) == 0)
        f = make_dup(sent_frames[$urandom_range(0, sent_frames.size()-1)]);
      else f = make_frame($urandom_range(0, NUM_PEERS - 1), $urandom_range(0, 3) == 0 ? 1 : 0);
      sent_frames.push_back(f);
      send_frame(f);
      if (n % 20 == 19) $display("  sent %0d frames, %0d completed", n + 1, completed);
    end
    wait_drained();
    $display("phase 1 done: %0d frames completed, %0d W beats", completed, w_beats);

    // Line-rate PUT stream without backpressure
    stress = 1'b0;
    b_latency_max = 115;
    repeat (4) @(posedge clk);
    start_cycle   = cycle;
    start_records = records_done;
    $display("phase 2: 24 frames of 64 unaligned 64-byte PUT records");
    for (int n = 0; n < 24; n++) begin
      f = make_frame($urandom_range(0, NUM_PEERS - 1), 2);
      send_frame(f);
    end
    wait_drained();
    rate = real'(records_done - start_records) / real'(cycle - start_cycle);
    $display("phase 2 done: %0d records in %0d cycles, %.3f records a cycle",
             records_done - start_records, cycle - start_cycle, rate);
    check(rate >= 0.45, "64-byte PUT records at 0.45 a cycle or more");

    compare_memory();

    // Reset in mid-traffic, then a frame in the first cycle after it
    $display("phase 3: reset with frames in flight");
    stress = 1'b1;
    b_latency_max = 60;
    fork
      begin
        for (int n = 0; n < 1000; n++) begin
          send_frame(make_frame($urandom_range(0, NUM_PEERS - 1), 0));
        end
      end
    join_none
    repeat ($urandom_range(100, 400)) @(posedge clk);
    disable fork;
    rst <= 1'b1;
    s_req_valid <= 1'b0;
    s_req_body_valid <= 1'b0;
    $display("  reset asserted after %0d frames completed", completed);
    repeat (3) @(posedge clk);
    clear_model();
    check(!s_req_ready && !s_req_body_ready && !m_wr_bready, "inputs closed in reset");
    rst <= 1'b0;
    f = make_frame($urandom_range(0, NUM_PEERS - 1), 0);
    send_frame(f);
    check(accept_wait == 1, "frame taken in the first cycle after reset");
    for (int n = 0; n < 40; n++) send_frame(make_frame($urandom_range(0, NUM_PEERS - 1), 0));
    wait_drained();
    $display("phase 3 done: %0d frames completed", completed);
    compare_memory();

    // A duplicate whose job waits for the RESP builder keeps its peer busy, although it holds no
    // receive window entry, so the peer cannot reopen under it
    $display("phase 4: duplicate jobs held at the job port");
    stress   = 1'b0;
    job_hold = 1'b1;
    for (int n = 0; n < 3; n++) begin
      int   peer = 5 + 9 * n;
      Frame orig;
      do orig = make_frame(peer, 0); while (orig.gets == 0);
      sent_frames.push_back(orig);
      send_frame(orig);
      wait_drained_to_jobs();
      job_hold = 1'b0;
      wait_drained();
      job_hold = 1'b1;
      repeat (3) @(posedge clk);
      check(peer_req_busy == '0, $sformatf("no peer busy after the job of peer %0d", peer));
      send_frame(make_dup(orig));
      wait_drained_to_jobs();
      check(m_job_valid && m_job_dup && m_job_peer == 8'(peer), $sformatf(
            "duplicate job of peer %0d waits at the job port", peer));
      for (int k = 0; k < 300; k++) begin
        @(posedge clk);
        check(peer_req_busy[peer], $sformatf(
              "peer %0d busy while its duplicate job waits, cycle %0d", peer, k));
      end
      job_hold = 1'b0;
      wait_drained();
      repeat (3) @(posedge clk);
      check(peer_req_busy == '0, $sformatf(
            "no peer busy once the duplicate job of peer %0d left", peer));
      job_hold = 1'b1;
    end
    job_hold = 1'b0;
    $display("phase 4 done: %0d busy vectors compared", busy_checks);

    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
