// Remote key tests, included in tb_tests

// Window 6 of every engine grants remote write alone over 4 KB below the remote windows, so a
// byte past its end lies outside every window with remote rights
localparam int RKEY_WINDOW = 6;
localparam int RKEY_TAG = 'h066;
localparam longint unsigned RKEY_BASE = TARGET_BASE - 64'h1000_0000;
localparam int RKEY_BYTES = 4096;

// Node 7 is a peer of the last engine that no engine plays, and sends it raw frames
localparam int RKEY_PHANTOM = 7;
localparam int RKEY_PHANTOM_EPOCH = 8'h3A;
localparam longint unsigned RKEY_PHANTOM_BASE = TARGET_BASE + 64'h1800_0000;

localparam int RKEY_CASES = 3;
localparam int RKEY_EPISODES = 6;
localparam int RKEY_REQUESTER[RKEY_EPISODES] = '{0, 1, 2, 0, 1, 0};
localparam int RKEY_RESPONDER[RKEY_EPISODES] = '{1, 2, 3, 2, 3, 3};

// Requests to live destinations keep their local buffers above those of the episodes. A GET
// landing on the source of a refused PUT between two sends would change the payload that the
// switch expects to see again.
localparam longint unsigned RKEY_LIVE_LOCAL = RKEY_EPISODES * 4096;

function automatic string rkey_case_name(int which);
  case (which)
    0: return "PUT past its window";
    1: return "GET without remote read";
    default: return "FADD without the atomic right";
  endcase
endfunction

// The failing request of one case, with the key of window 6
function automatic wqe rkey_bad_request(int node, int dest, int which);
  wqe w;
  case (which)
    0: begin
      w = make_put(node, dest, 128, 0, 1024);
      w.raddr = RKEY_BASE + RKEY_BYTES - 64;
    end
    1: begin
      w = make_get(node, dest, 64, 0, 2048);
      w.raddr = RKEY_BASE + 256;
    end
    default: w = make_fadd(node, dest, RKEY_BASE + 512, 64'h1234);
  endcase
  w.rkey = (RKEY_TAG << 4) | RKEY_WINDOW;
  w.rkey_chosen = 1;
  return w;
endfunction

// One record of a raw REQ frame from the phantom
function automatic void rkey_raw_record(ref byte unsigned records[$], input int opcode,
                                        input longint unsigned raddr, input int length,
                                        input int atomic_sequence);
  int header_length = (opcode == OP_CAS) ? 8 : length;
  int key = remote_key(raddr);
  int data_bytes = (opcode == OP_PUT) ? round16(length) : 16;
  records.push_back(8'((opcode << 4) | ((header_length - 1) >> 8)));
  records.push_back(8'(header_length - 1));
  records.push_back(8'(key >> 8));
  records.push_back(8'(key));
  for (int i = 0; i < 2; i++) begin
    records.push_back(8'(atomic_sequence >> 8));
    records.push_back(8'(atomic_sequence));
  end
  for (int i = 7; i >= 0; i--) records.push_back(8'(raddr >> (8 * i)));
  for (int i = 0; i < data_bytes; i++) records.push_back(i < length ? 8'($urandom) : 8'h00);
endfunction

function automatic frame rkey_raw_frame(int psn, byte unsigned records[$], int count);
  byte unsigned bytes[];
  bytes = new[records.size()];
  foreach (records[i]) bytes[i] = records[i];
  return build_frame(RKEY_PHANTOM, NODES - 1, FT_REQ, RKEY_PHANTOM_EPOCH, psn, net.open_psn, count,
                     bytes);
endfunction

// Poll a peer entry until the retry limit takes it DOWN
task automatic rkey_wait_down(int node, int dest, longint unsigned deadline, output bit down);
  bit [31:0] state;
  do begin
    hosts[node].read_reg(REG_PEERS + 16 * dest, state);
    if (state[1:0] == PEER_DOWN) break;
    hosts[node].cycles(64);
  end while (net.cycle < deadline);
  down = (state[1:0] == PEER_DOWN);
  if (!down) return;
  net.peer_down(node, dest);
  hosts[node].peer_state[dest] = PEER_DOWN;
  net.peer_state[node][dest] = PEER_DOWN;
endtask

// Records refused by the responder's key checks: each case alone in a frame and among good
// records, from engines to engines, and a misaligned CAS in raw frames from a phantom peer
task automatic test_remote_key();
  int rto = 2000;
  int limit = 3;
  int phantom_node = NODES - 1;
  int psn[RKEY_EPISODES];
  wqe bad[RKEY_EPISODES];
  wqe refused[RKEY_EPISODES][$];
  wqe live[$];
  byte unsigned original[RKEY_EPISODES][longint unsigned];
  int key_fail[NODES];
  int timeouts[NODES];
  int raw_refused = 0;
  byte unsigned raw_good[longint unsigned];
  byte unsigned records[$];
  longint unsigned start;
  int waited;
  int changed;
  if (NODES < 5) $fatal(1, "remote_key needs five engines");

  // Hold formation long enough that the requests of one doorbell, fetched in
  // more than one ring read, still form one frame as the refusals assume
  retx_bring_up(rto, 4096, 512, limit);
  for (int n = 0; n < NODES; n++) begin
    hosts[n].write_key(RKEY_WINDOW, RKEY_BASE, RKEY_BYTES, RKEY_TAG, ACC_REMOTE_WRITE);
    fill_region(n, RKEY_BASE, 2 * RKEY_BYTES);
    fill_region(n, LOCAL_BASE + RKEY_LIVE_LOCAL, WINDOW);
    key_fail[n] = 0;
    timeouts[n] = 0;
  end
  hosts[phantom_node].write_peer(RKEY_PHANTOM, PEER_UP, RKEY_PHANTOM_EPOCH);
  hosts[phantom_node].wait_peer(RKEY_PHANTOM, PEER_UP, RKEY_PHANTOM_EPOCH);
  net.sink_macs.push_back(node_mac(RKEY_PHANTOM));
  fill_region(phantom_node, RKEY_PHANTOM_BASE, 4096);
  clear_all_counters();

  // The refused requests, three alone in a frame and three among good records. No engine of
  // a refused pair sends to the other way, so only the refused destination goes DOWN.
  for (int e = 0; e < RKEY_EPISODES; e++) begin
    int n = RKEY_REQUESTER[e];
    int d = RKEY_RESPONDER[e];
    int which = e % RKEY_CASES;
    wqe list[$];
    psn[e] = net.next_psn[n][d];
    bad[e] = rkey_bad_request(n, d, which);
    if (e >= RKEY_CASES) begin
      list.push_back(make_put(n, d, 200, 4096 * e, 4096 * e));
      list.push_back(make_get(n, d, 300, 4096 * e + 512, 4096 * e + 512));
    end
    list.push_back(bad[e]);
    if (e >= RKEY_CASES) list.push_back(make_put(n, d, 96, 4096 * e + 1024, 4096 * e + 1024));
    foreach (list[i])
    for (int b = 0; b < list[i].length; b++)
    original[e][list[i].raddr+b] = memories[d].read_byte(list[i].raddr + b);
    post_all(n, list);
    foreach (list[i]) begin
      list[i].remote_refused = 1;
      list[i].allowed.delete();
      list[i].allowed.push_back(ST_RETRY_EXCEEDED);
      refused[e].push_back(list[i]);
    end
    check(bad[e].allowed.size() == 1 && bad[e].allowed[0] == ST_RETRY_EXCEEDED, $sformatf(
          "remote_key: the model refuses the %s from node %0d at node %0d", rkey_case_name(which),
          n, d));
    timeouts[n] += limit + 1;
    $display("[%0t] remote_key: node %0d to node %0d, %s %s, PSN %0d", $time, n, d,
             rkey_case_name(which), e < RKEY_CASES ? "alone" : "among good records", psn[e]);
  end

  // Other destinations run on: every engine to the last, and the last to every engine
  for (int n = 0; n < NODES; n++) begin
    wqe list[$];
    if (n == NODES - 1) for (int i = 0; i < 24; i++) list.push_back(random_request(n, i % n));
    else for (int i = 0; i < 24; i++) list.push_back(random_request(n, NODES - 1));
    foreach (list[i]) begin
      list[i].laddr += RKEY_LIVE_LOCAL;
      live.push_back(list[i]);
    end
    post_all(n, list);
  end

  // Raw frames from the phantom: a misaligned CAS alone, the same among good PUTs, a good PUT
  // behind both, and the first again
  records.delete();
  rkey_raw_record(records, OP_CAS, RKEY_PHANTOM_BASE + 4, 8, 1);
  net.inject(phantom_node, rkey_raw_frame(net.open_psn, records, 1));
  raw_refused++;
  begin
    byte unsigned mixed[$];
    rkey_raw_record(mixed, OP_PUT, RKEY_PHANTOM_BASE + 64'h100, 64, 0);
    rkey_raw_record(mixed, OP_CAS, RKEY_PHANTOM_BASE + 64'h204, 8, 2);
    rkey_raw_record(mixed, OP_PUT, RKEY_PHANTOM_BASE + 64'h300, 32, 0);
    net.inject(phantom_node, rkey_raw_frame((net.open_psn + 1) & 24'hFF_FFFF, mixed, 3));
    raw_refused++;
  end
  begin
    byte unsigned good[$];
    rkey_raw_record(good, OP_PUT, RKEY_PHANTOM_BASE + 64'h400, 48, 0);
    for (int i = 0; i < 48; i++) raw_good[RKEY_PHANTOM_BASE+64'h400+i] = good[16+i];
    net.inject(phantom_node, rkey_raw_frame((net.open_psn + 2) & 24'hFF_FFFF, good, 1));
  end
  hosts[0].cycles(200);
  net.inject(phantom_node, rkey_raw_frame(net.open_psn, records, 1));
  raw_refused++;
  key_fail[phantom_node] += raw_refused;

  // Wait for the retry limit to take every refused destination DOWN
  start = net.cycle;
  for (int e = 0; e < RKEY_EPISODES; e++) begin
    bit down;
    int n = RKEY_REQUESTER[e];
    int d = RKEY_RESPONDER[e];
    if (net.peer_state[n][d] == PEER_DOWN) continue;
    rkey_wait_down(n, d, start + (limit + 4) * (rto + 1000), down);
    check(down, $sformatf("remote_key: node %0d took node %0d DOWN at the retry limit", n, d));
  end
  for (int e = 0; e < RKEY_EPISODES; e++) begin
    frame copies[$];
    int n = RKEY_REQUESTER[e];
    int d = RKEY_RESPONDER[e];
    request_copies(n, d, psn[e], copies);
    check(copies.size() == limit + 1, $sformatf(
          "remote_key: node %0d sent PSN %0d to node %0d %0d times, expected %0d", n, psn[e], d,
          copies.size(), limit + 1));
    key_fail[d] += copies.size();
    foreach (copies[c])
    check(copies[c].b[62] == refused[e].size(), $sformatf(
          "remote_key: copy %0d of PSN %0d from node %0d carries %0d records, expected %0d", c,
          psn[e], n, copies[c].b[62], refused[e].size()));
  end

  // Wait for the phantom's frames to be answered
  waited = 0;
  while (waited < 20000 && !(net.rx_queue[phantom_node].size() == 0 && net.sunk.size() > 0 &&
                             net.sunk[$].field64(54) != 0)) begin
    hosts[0].cycles(100);
    waited += 100;
  end

  // Check the phantom's region before the model learns its good PUT
  changed = 0;
  for (int i = 0; i < 4096; i++) begin
    longint unsigned addr = RKEY_PHANTOM_BASE + i;
    byte unsigned seen = memories[phantom_node].read_byte(addr);
    if (raw_good.exists(addr)) begin
      if (seen != raw_good[addr]) changed++;
    end else if (!list_has(model.images[phantom_node].get(addr), seen)) changed++;
  end
  check(changed == 0, $sformatf(
        "remote_key: only the phantom's good PUT was written (%0d bytes wrong)", changed));
  foreach (raw_good[addr]) model.images[phantom_node].set_known(addr, raw_good[addr]);
  finish_episode("remote_key", 200000);

  // Nothing of a refused frame was written, and the phantom's good PUT was
  for (int e = 0; e < RKEY_EPISODES; e++) begin
    changed = 0;
    foreach (original[e][addr])
    if (memories[RKEY_RESPONDER[e]].read_byte(addr) != original[e][addr]) changed++;
    check(changed == 0, $sformatf(
          "remote_key: the refused frame from node %0d left node %0d unchanged (%0d of %0d bytes written)",
          RKEY_REQUESTER[e], RKEY_RESPONDER[e], changed, original[e].size()));
    foreach (refused[e][i])
    check(refused[e][i].status_seen == ST_RETRY_EXCEEDED, $sformatf(
          "remote_key: %s completed with RETRY_EXCEEDED (%h)", refused[e][i].describe(),
          refused[e][i].status_seen));
  end
  changed = 0;
  foreach (live[i]) if (live[i].status_seen != ST_OK) changed++;
  check(changed == 0, $sformatf(
        "remote_key: the %0d requests to live destinations completed OK (%0d did not)",
        live.size(), changed));

  // The ACK PSN to the phantom stops at its refused frame, and the SACK shows the good one
  check(net.sunk.size() > 0, "remote_key: the phantom's good frame was acknowledged");
  foreach (net.sunk[i])
  check(net.sunk[i].frame_type() == FT_ACK && net.sunk[i].field(51, 3) == net.open_psn, $sformatf(
        "remote_key: ACK %0d to the phantom has ACK PSN %0d, the refused PSN %0d", i,
        net.sunk[i].field(51, 3), net.open_psn));
  if (net.sunk.size() > 0)
    check(net.sunk[$].field64(54) == 64'h2, $sformatf(
          "remote_key: the last SACK to the phantom is %h, the good frame alone", net.sunk[$].field64(
          54)));

  for (int n = 0; n < NODES; n++) begin
    $display("[%0t] remote_key: node %0d expects RX_KEY_FAIL %0d and TIMEOUTS %0d", $time, n,
             key_fail[n], timeouts[n]);
    counter_expect[n][CNT_RX_KEY_FAIL] = key_fail[n];
    counter_expect[n][CNT_TIMEOUTS] = timeouts[n];
  end
  check_counters("remote_key");
endtask
