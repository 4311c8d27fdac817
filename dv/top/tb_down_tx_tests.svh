// Frames waiting in TX when their peer goes DOWN

// First cycle after the W handshake of a STATE write of DOWN in which no REQ
// frame to the peer may be first presented
localparam int DOWN_TX_BOUND = 3;

typedef struct {
  longint unsigned cycle;
  int frame_type;
  int dst;
  int epoch;
} tx_start_t;

bit down_tx_watch;
bit down_tx_open;
int down_tx_peer;
longint unsigned down_tx_w;
tx_start_t down_tx_starts[$];

// Note each frame of node 0 as its first beat is presented, and the STATE write of DOWN
always @(negedge clk) begin
  if (down_tx_watch) begin
    if (mon_tx_valid[0] && !down_tx_open) begin
      tx_start_t s;
      s.cycle = net.cycle;
      s.frame_type = mon_tx_data[0][42*8+:4];
      s.dst = mon_tx_data[0][45*8+:8];
      s.epoch = mon_tx_data[0][46*8+:8];
      down_tx_starts.push_back(s);
      down_tx_open = 1;
    end
    if (mon_tx_valid[0] && mon_tx_ready[0] && mon_tx_last[0]) down_tx_open = 0;
    if (down_tx_w == 0 && g_node[0].port_if.wvalid && g_node[0].port_if.wready &&
        g_node[0].port_if.awaddr == 16'(REG_PEERS + 16 * down_tx_peer) &&
        g_node[0].port_if.wdata[1:0] == PEER_DOWN)
      down_tx_w = net.cycle;
  end
end

// A peer goes DOWN, and asks for a new session, while its REQ frames wait at a stalled TX port
task automatic test_down_tx_queued();
  localparam int A = 1;
  localparam int B = 2;
  wqe list[$];
  int old_late = 0, old_early = 0, b_late = 0, new_frames = 0;
  bring_up(10, 10, 4096, 0);
  fill_all();
  down_tx_peer = A;
  down_tx_w = 0;
  down_tx_watch = 1;

  // Post the PUTs while the MAC holds TREADY low
  $display("[%0t] down_tx_queued: 12 PUTs wait at a stalled TX port", $time);
  mac_tx_ready_pct[0] = 0;
  for (int i = 0; i < 12; i++) begin
    wqe w = make_put(0, (i % 3 == 2) ? B : A, $urandom_range(300, 16), 1024 * i, 1024 * i);
    hosts[0].post(w);
    hosts[0].doorbell();
    if (w.dest == A) begin
      w.allowed.delete();
      w.allowed.push_back(ST_PEER_DOWN);
    end
    hosts[0].cycles(30);
  end
  hosts[0].cycles(1500);

  // Take A DOWN, ask for epoch 2, and let the MAC run again
  hosts[0].write_peer(A, PEER_DOWN, 1);
  hosts[0].write_reg(REG_PEERS + 16 * A, PEER_UP | (2 << 8));
  wait (net.cycle >= down_tx_w + 100);
  $display("[%0t] down_tx_queued: DOWN W handshake at cycle %0d, MAC runs at %0d", $time,
           down_tx_w, net.cycle);
  mac_tx_ready_pct[0] = 100;
  hosts[0].wait_done(100000, "down_tx_queued DOWN");

  // Open the new session at both ends and use it
  hosts[A].write_peer(0, PEER_DOWN, 1);
  hosts[A].write_reg(REG_PEERS, PEER_UP | (2 << 8));
  hosts[A].wait_peer(0, PEER_UP, 2);
  hosts[0].wait_peer(A, PEER_UP, 2);
  for (int i = 0; i < 4; i++) begin
    list.push_back(make_put(0, A, $urandom_range(300, 16), 12288 + 1024 * i, 12288 + 1024 * i));
  end
  post_all(0, list);
  finish_episode("down_tx_queued");
  down_tx_watch = 0;

  // Check the first beat of every frame against the DOWN
  foreach (down_tx_starts[i]) begin
    tx_start_t s = down_tx_starts[i];
    if (s.frame_type != FT_REQ || s.cycle < down_tx_w) continue;
    if (s.dst == B) b_late++;
    if (s.dst != A) continue;
    if (s.epoch == 2) new_frames++;
    else if (s.cycle < down_tx_w + DOWN_TX_BOUND) old_early++;
    else begin
      old_late++;
      check(0, $sformatf(
            "down_tx_queued: REQ to A of epoch %0d starts %0d cycles after the DOWN",
            s.epoch,
            s.cycle - down_tx_w
            ));
    end
  end
  $display("[%0t] down_tx_queued: REQs after the DOWN: %0d to B, %0d old to A within %0d cycles",
           $time, b_late, old_early, DOWN_TX_BOUND);
  $display("[%0t] down_tx_queued: %0d old REQs to A later, %0d of the new session", $time,
           old_late, new_frames);
  check(b_late > 0, "down_tx_queued: REQ frames waited in TX at the DOWN");
  check(new_frames > 0, "down_tx_queued: the new session carries REQs to A");
  counter_expect[0][CNT_RX_FRAMES] = -1;
  counter_expect[0][CNT_RX_PEER_DOWN] = -1;
  counter_expect[0][CNT_RX_BAD_EPOCH] = -1;
  counter_expect[A][CNT_RX_FRAMES] = -1;
  counter_expect[A][CNT_RX_BAD_EPOCH] = -1;
  check_counters("down_tx_queued");
endtask
