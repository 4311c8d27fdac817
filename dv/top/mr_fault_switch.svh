// Switch fault injection

// One frame copy waiting in a switch direction
class fault_entry;
  frame f;
  longint unsigned due;
  int passes_left;
  longint unsigned deadline;
  bit late;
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
