// ============================================================================
// vl_tb_dac_monitor.svh : slot history and DAC port self-checks
// ============================================================================

// Slot s is sampled on the DAC port at edge s + 482
localparam int DAC_OFFSET = 482;
localparam int MAX_EDGES  = 1 << 18;
localparam int OPEN_END   = 32'h7FFF_FFFF;

class vl_dac_monitor;
  bit      slot_ready[];
  bit      slot_valid[];
  shortint slot_i[];
  shortint slot_q[];
  int      slots;

  // slot intervals [from, to) whose output must equal the input bit-exactly
  int      exact_from[$];
  int      exact_to[$];

  // slot interval whose output magnitude must stay at or below a limit
  int      bound_from = OPEN_END;
  int      bound_to = OPEN_END;
  real     bound_level;

  // slot intervals [from, to) whose output must equal one given value
  int      value_from[$];
  int      value_to[$];
  shortint value_i[$];
  shortint value_q[$];

  // samples above stat_level at the input and at the output, from stat_from
  int      stat_from = OPEN_END;
  real     stat_level;
  int      inputs_above;
  int      outputs_above;

  int      valid_outputs;
  int      exact_outputs;
  int      bounded_outputs;
  int      valued_outputs;
  real     peak_input;
  real     peak_output;

  function new();
    slot_ready = new[MAX_EDGES];
    slot_valid = new[MAX_EDGES];
    slot_i = new[MAX_EDGES];
    slot_q = new[MAX_EDGES];
  endfunction

  // Every register starts at its reset value, which passes the input through
  function void start_segment();
    slots = 0;
    exact_from.delete();
    exact_to.delete();
    exact_from.push_back(0);
    exact_to.push_back(OPEN_END);
    bound_from = OPEN_END;
    bound_to = OPEN_END;
    value_from.delete();
    value_to.delete();
    value_i.delete();
    value_q.delete();
  endfunction

  function void exact_open(int slot);
    exact_from.push_back(slot);
    exact_to.push_back(OPEN_END);
  endfunction

  function void exact_close(int slot);
    foreach (exact_to[index]) begin
      if (exact_to[index] > slot) exact_to[index] = slot;
      if (exact_from[index] > slot) exact_from[index] = slot;
    end
  endfunction

  function bit is_exact(int slot);
    foreach (exact_from[index])
      if (slot >= exact_from[index] && slot < exact_to[index]) return 1'b1;
    return 1'b0;
  endfunction

  function void bound_magnitude(int from, int to, real level);
    bound_from = from;
    bound_to = to;
    bound_level = level;
  endfunction

  function void bound_close(int slot);
    if (bound_to > slot) bound_to = slot;
  endfunction

  function void value_open(int slot, shortint i, shortint q);
    value_from.push_back(slot);
    value_to.push_back(OPEN_END);
    value_i.push_back(i);
    value_q.push_back(q);
  endfunction

  function void value_close(int slot);
    foreach (value_to[index]) begin
      if (value_to[index] > slot) value_to[index] = slot;
      if (value_from[index] > slot) value_from[index] = slot;
    end
  endfunction

  function void count_above(int from, real level);
    stat_from = from;
    stat_level = level;
    inputs_above = 0;
    outputs_above = 0;
  endfunction

  function int underflows(int from, int to);
    int count = 0;
    if (from < 0) from = 0;
    if (to > slots) to = slots;
    for (int slot = from; slot < to; slot++) if (slot_ready[slot] && !slot_valid[slot]) count++;
    return count;
  endfunction

  function void note_slot(int edge_num, bit ready, bit valid, shortint i, shortint q);
    real magnitude;
    if (edge_num >= MAX_EDGES) return;
    slot_ready[edge_num] = ready;
    slot_valid[edge_num] = valid;
    slot_i[edge_num] = valid ? i : 16'sd0;
    slot_q[edge_num] = valid ? q : 16'sd0;
    slots = edge_num + 1;
    magnitude = $sqrt(real'(i) * real'(i) + real'(q) * real'(q));
    if (valid && magnitude > peak_input) peak_input = magnitude;
    if (valid && edge_num >= stat_from && magnitude > stat_level) inputs_above++;
  endfunction

  // Returns an empty string or the reason the DAC sample is wrong
  function string check(int edge_num, bit valid, shortint i, shortint q);
    int slot = edge_num - DAC_OFFSET;
    bit expect_valid;
    real magnitude;
    if (slot < 0) expect_valid = 1'b0;
    else if (slot >= slots) return $sformatf("edge %0d: slot %0d was never sampled", edge_num, slot);
    else expect_valid = slot_valid[slot];

    if (valid != expect_valid)
      return $sformatf("edge %0d: dac_valid %0d for slot %0d, expected %0d", edge_num, valid,
                       slot, expect_valid);
    if (!valid) begin
      if (i != 0 || q != 0)
        return $sformatf("edge %0d: invalid slot %0d leaves as (%0d, %0d), expected zero",
                         edge_num, slot, i, q);
      return "";
    end

    valid_outputs++;
    magnitude = $sqrt(real'(i) * real'(i) + real'(q) * real'(q));
    if (magnitude > peak_output) peak_output = magnitude;
    if (slot >= stat_from && magnitude > stat_level) outputs_above++;
    if (is_exact(slot)) begin
      exact_outputs++;
      if (i != slot_i[slot] || q != slot_q[slot])
        return $sformatf("edge %0d: slot %0d leaves as (%0d, %0d), expected (%0d, %0d) unchanged",
                         edge_num, slot, i, q, slot_i[slot], slot_q[slot]);
    end
    foreach (value_from[index]) begin
      if (slot < value_from[index] || slot >= value_to[index]) continue;
      valued_outputs++;
      if (i != value_i[index] || q != value_q[index])
        return $sformatf("edge %0d: slot %0d leaves as (%0d, %0d), expected (%0d, %0d)",
                         edge_num, slot, i, q, value_i[index], value_q[index]);
    end
    if (slot >= bound_from && slot < bound_to) begin
      bounded_outputs++;
      if (magnitude > bound_level)
        return $sformatf("edge %0d: slot %0d magnitude %0.1f above the limit %0.1f", edge_num,
                         slot, magnitude, bound_level);
    end
    return "";
  endfunction
endclass
