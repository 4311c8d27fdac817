// Switch fault injection

// One frame copy waiting in a switch direction
class fault_entry;
  frame f;
  longint unsigned due;
  int passes_left;
  longint unsigned deadline;
  bit late;
endclass

// Frame selection: -1 in a field matches any value
localparam int SELECT_ANY = -1;
localparam int SELECT_DROP = 0;
localparam int SELECT_COPY = 1;
localparam int SELECT_HOLD = 2;

// One rule picks frames of one direction by type, PSN and ACK PSN. From the nth matching frame
// on, count frames (-1 for every one) are dropped, copied on delivery or held back.
class frame_rule;
  int src;
  int dst;
  int frame_type;
  int psn;
  int ack_psn;
  int nth;
  int count;
  int action;
  int matched;
  int taken;
  frame kept[$];
  longint unsigned taken_at[$];

  function bit picks(int from, int to, frame f);
    if (src != SELECT_ANY && src != from) return 0;
    if (dst != SELECT_ANY && dst != to) return 0;
    if (frame_type != SELECT_ANY && frame_type != f.frame_type()) return 0;
    if (psn != SELECT_ANY && (psn & 24'hFF_FFFF) != f.field(48, 3)) return 0;
    if (ack_psn != SELECT_ANY && (ack_psn & 24'hFF_FFFF) != f.field(51, 3)) return 0;
    return 1;
  endfunction

  function bit done();
    return count >= 0 && taken >= count;
  endfunction
endclass

class fault_switch;
  // Rates in frames per thousand, per direction
  int drop_rate[MAX_NODES][MAX_NODES];
  int dup_rate[MAX_NODES][MAX_NODES];
  int reorder_rate[MAX_NODES][MAX_NODES];
  int delay_rate[MAX_NODES][MAX_NODES];

  // Shape of a delay and of a reordering
  int delay_max;
  int late_max;
  int reorder_span;
  int reorder_wait;

  // Frames per direction, and frames ready for each destination
  fault_entry lanes[MAX_NODES][MAX_NODES][$];
  frame released[MAX_NODES][$];
  int waiting;

  // Counts per direction
  int accepted[MAX_NODES][MAX_NODES];
  int dropped[MAX_NODES][MAX_NODES];
  int duplicated[MAX_NODES][MAX_NODES];
  int delayed[MAX_NODES][MAX_NODES];
  int reordered[MAX_NODES][MAX_NODES];
  int overtaken[MAX_NODES][MAX_NODES];

  // Rules that pick single frames
  frame_rule rules[$];

  function new();
    delay_max = 1500;
    late_max = 3000;
    reorder_span = 6;
    reorder_wait = 800;
  endfunction

  function bit active(int src, int dst);
    return drop_rate[src][dst] + dup_rate[src][dst] + reorder_rate[src][dst] +
      delay_rate[src][dst] > 0;
  endfunction

  function bit roll(int rate);
    if (rate <= 0) return 0;
    return $urandom_range(999) < rate;
  endfunction

  // Set every fault of one kind in both directions between two nodes
  function void set_pair(int a, int b, int drop, int dup, int reorder, int delay);
    drop_rate[a][b] = drop;
    drop_rate[b][a] = drop;
    dup_rate[a][b] = dup;
    dup_rate[b][a] = dup;
    reorder_rate[a][b] = reorder;
    reorder_rate[b][a] = reorder;
    delay_rate[a][b] = delay;
    delay_rate[b][a] = delay;
  endfunction

  // Take a frame from the wire and decide its fate
  function void accept(int src, int dst, frame f, longint unsigned cycle);
    int copies;
    fault_entry e;
    accepted[src][dst]++;
    if (roll(drop_rate[src][dst])) begin
      dropped[src][dst]++;
      return;
    end
    copies = 1;
    if (roll(dup_rate[src][dst])) begin
      copies = 2;
      duplicated[src][dst]++;
    end
    for (int c = 0; c < copies; c++) begin
      e = new();
      e.f = (c == 0) ? f : f.copy();
      e.due = cycle;
      e.passes_left = 0;
      e.late = 0;

      // Send half the copies late, past the frames that follow the original
      if (c == 1 && $urandom_range(1)) begin
        e.due  = cycle + 1 + $urandom_range(late_max - 1);
        e.late = 1;
      end
      if (roll(delay_rate[src][dst])) begin
        e.due = cycle + 1 + $urandom_range(delay_max - 1);
        delayed[src][dst]++;
      end
      if (roll(reorder_rate[src][dst])) begin
        e.passes_left = 1 + $urandom_range(reorder_span - 1);
        e.deadline = cycle + reorder_wait;
        reordered[src][dst]++;
      end
      lanes[src][dst].push_back(e);
      waiting++;
    end
  endfunction

  // Release the frames that are due. A delayed frame holds back the frames behind it, so
  // delay alone keeps the order. A reordered frame waits until later frames pass it, and a
  // late copy until its time.
  function void tick(longint unsigned cycle);
    fault_entry keep[$];
    fault_entry e;
    bit blocked;
    if (waiting == 0) return;
    for (int s = 0; s < MAX_NODES; s++)
    for (int d = 0; d < MAX_NODES; d++) begin
      if (lanes[s][d].size() == 0) continue;
      keep.delete();
      blocked = 0;
      for (int i = 0; i < lanes[s][d].size(); i++) begin
        e = lanes[s][d][i];
        if (e.passes_left > 0 && cycle >= e.deadline) e.passes_left = 0;
        if (blocked || e.passes_left > 0 || e.due > cycle) begin
          if (e.passes_left == 0 && !e.late) blocked = 1;
          keep.push_back(e);
          continue;
        end
        released[d].push_back(e.f);
        waiting--;
        foreach (keep[k]) begin
          if (keep[k].passes_left > 0) begin
            keep[k].passes_left--;
            overtaken[s][d]++;
            if (keep[k].passes_left == 0) blocked = 1;
          end
        end
      end
      lanes[s][d] = keep;
    end
  endfunction

  // Add a rule and return it, so that the test can read what it took
  function frame_rule add_rule(int src, int dst, int frame_type, int psn = SELECT_ANY,
                               int nth = 1, int count = 1, int action = SELECT_DROP,
                               int ack_psn = SELECT_ANY);
    frame_rule r = new();
    r.src = src;
    r.dst = dst;
    r.frame_type = frame_type;
    r.psn = psn;
    r.ack_psn = ack_psn;
    r.nth = nth;
    r.count = count;
    r.action = action;
    rules.push_back(r);
    return r;
  endfunction

  function void clear_rules();
    rules.delete();
  endfunction

  // Apply the rules to a frame leaving src; 1 when the frame goes no further
  function bit select(int src, int dst, frame f, longint unsigned cycle);
    bit consumed = 0;
    if (f.b.size() < 64) return 0;
    foreach (rules[i]) begin
      frame_rule r = rules[i];
      if (consumed || r.done() || !r.picks(src, dst, f)) continue;
      r.matched++;
      if (r.matched < r.nth) continue;
      r.taken++;
      r.taken_at.push_back(cycle);
      case (r.action)
        SELECT_DROP: consumed = 1;
        SELECT_HOLD: begin
          r.kept.push_back(f);
          consumed = 1;
        end
        default: r.kept.push_back(f.copy());
      endcase
    end
    return consumed;
  endfunction

  function bit idle();
    return waiting == 0;
  endfunction

  function string summary(int src, int dst);
    return $sformatf(
        "%0d to %0d: %0d frames, %0d dropped, %0d duplicated, %0d delayed, %0d held for reordering (%0d overtakes)",
        src,
        dst,
        accepted[src][dst],
        dropped[src][dst],
        duplicated[src][dst],
        delayed[src][dst],
        reordered[src][dst],
        overtaken[src][dst]
    );
  endfunction
endclass
