// ============================================================================
// vl_cpg_chk.sv : bound assertions for the CFR pulse generators
// ============================================================================
module vl_cpg_chk (
    clk,
    rst_n,
    x_valid,
    x_i,
    x_q,
    r_in_i,
    r_in_q,
    pk_start,
    pk_gen,
    pk_bank,
    fsc_pulse_wr_en,
    fsc_pulse_wr_bank,
    cpg_y_valid,
    cpg_y_i,
    cpg_y_q,
    cpg_r_i,
    cpg_r_q,
    cpg_bank_busy,
    cpg_gen_start,
    cpg_gen_run,
    cpg_gen_last,
    cpg_gen_bank
);

  `include "vl_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic x_valid;
  input logic [VL_SAMPLE_W-1:0] x_i;
  input logic [VL_SAMPLE_W-1:0] x_q;
  input logic [VL_REMOVED_W-1:0] r_in_i;
  input logic [VL_REMOVED_W-1:0] r_in_q;
  input logic pk_start;
  input logic [VL_GEN_W-1:0] pk_gen;
  input logic pk_bank;
  input logic fsc_pulse_wr_en;
  input logic fsc_pulse_wr_bank;
  input logic cpg_y_valid;
  input logic [VL_SAMPLE_W-1:0] cpg_y_i;
  input logic [VL_SAMPLE_W-1:0] cpg_y_q;
  input logic [VL_REMOVED_W-1:0] cpg_r_i;
  input logic [VL_REMOVED_W-1:0] cpg_r_q;
  input logic [1:0] cpg_bank_busy;
  input logic [VL_NUM_GEN-1:0] cpg_gen_start;
  input logic [VL_NUM_GEN-1:0] cpg_gen_run;
  input logic [VL_NUM_GEN-1:0] cpg_gen_last;
  input logic [VL_NUM_GEN-1:0] cpg_gen_bank;

  // ---------------------------------------------------------------------------
  // Input valid history
  // ---------------------------------------------------------------------------
  logic [VL_PASS_LAT-1:0] chk_valid_pipe;

  // Cleared on the clock, because the assertions already sample rst_n as data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_valid_pipe <= '0;
    end else begin
      chk_valid_pipe <= {chk_valid_pipe[VL_PASS_LAT-2:0], x_valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Removed signal
  // ---------------------------------------------------------------------------
  // The inputs of the pass latency before are kept in rings of
  // VL_PASS_LAT - 1 entries and a last register, not in shifted arrays,
  // because Verilator copies every entry of a shifted array on every edge.
  // The last registers hold what the last stage of such an array would.
  localparam int CHK_RING = VL_PASS_LAT - 1;

  logic signed [VL_REMOVED_W-1:0] chk_x_i_ring[CHK_RING];
  logic signed [VL_REMOVED_W-1:0] chk_x_q_ring[CHK_RING];
  logic signed [VL_REMOVED_W-1:0] chk_r_i_ring[CHK_RING];
  logic signed [VL_REMOVED_W-1:0] chk_r_q_ring[CHK_RING];
  logic signed [VL_REMOVED_W-1:0] chk_x_i_last;
  logic signed [VL_REMOVED_W-1:0] chk_x_q_last;
  logic signed [VL_REMOVED_W-1:0] chk_r_i_last;
  logic signed [VL_REMOVED_W-1:0] chk_r_q_last;
  logic signed [VL_REMOVED_W-1:0] chk_r_i_expect;
  logic signed [VL_REMOVED_W-1:0] chk_r_q_expect;
  int                             chk_ring_ptr;

  // The pointer runs through reset like the data, and any start value
  // enters the range within one edge
  always_ff @(posedge clk) begin
    chk_x_i_last <= chk_x_i_ring[chk_ring_ptr];
    chk_x_q_last <= chk_x_q_ring[chk_ring_ptr];
    chk_r_i_last <= chk_r_i_ring[chk_ring_ptr];
    chk_r_q_last <= chk_r_q_ring[chk_ring_ptr];
    chk_x_i_ring[chk_ring_ptr] <= VL_REMOVED_W'($signed(x_i));
    chk_x_q_ring[chk_ring_ptr] <= VL_REMOVED_W'($signed(x_q));
    chk_r_i_ring[chk_ring_ptr] <= r_in_i;
    chk_r_q_ring[chk_ring_ptr] <= r_in_q;
    chk_ring_ptr <= (chk_ring_ptr < 0 || chk_ring_ptr >= CHK_RING - 1) ? 0 : chk_ring_ptr + 1;
  end

  assign chk_r_i_expect = chk_r_i_last + chk_x_i_last - VL_REMOVED_W'($signed(cpg_y_i));
  assign chk_r_q_expect = chk_r_q_last + chk_x_q_last - VL_REMOVED_W'($signed(cpg_y_q));

  a_removed_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_valid_pipe[VL_PASS_LAT-1] |-> cpg_r_i == chk_r_i_expect && cpg_r_q == chk_r_q_expect)
  else $error("removed signal differs from r_in + x - y of the same slot");

  // ---------------------------------------------------------------------------
  // Slot timing
  // ---------------------------------------------------------------------------
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) cpg_y_valid == chk_valid_pipe[VL_PASS_LAT-1])
  else $error("output valid differs from the input valid of the pass latency before");

  // ---------------------------------------------------------------------------
  // Generator starts
  // ---------------------------------------------------------------------------
  a_start_gen_range :
  assert property (@(posedge clk) disable iff (!rst_n) pk_start |-> pk_gen < VL_NUM_GEN[VL_GEN_W-1:0])
  else $error("start names a generator that does not exist");

  a_start_marks_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pk_start |=> cpg_bank_busy[$past(pk_bank)])
  else $error("bank busy not raised in the cycle after a start");

  // ---------------------------------------------------------------------------
  // Per generator
  // ---------------------------------------------------------------------------
  logic [VL_NUM_GEN-1:0] chk_kept_prev;
  logic [VL_NUM_GEN-1:0] chk_bank_prev;

  // A running generator that is not restarted keeps its bank
  always_ff @(posedge clk) begin
    chk_kept_prev <= cpg_gen_run & ~cpg_gen_start;
    chk_bank_prev <= cpg_gen_bank;
  end

  for (genvar g = 0; g < VL_NUM_GEN; g = g + 1) begin : gen_chk

    a_start_while_running :
    assert property (@(posedge clk) disable iff (!rst_n)
        cpg_gen_start[g] |-> !cpg_gen_run[g] || cpg_gen_last[g])
    else $error("start arrived for generator %0d while it is still running", g);

    a_bank_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_kept_prev[g] |-> cpg_gen_bank[g] == chk_bank_prev[g])
    else $error("generator %0d changed its pulse bank in mid-pulse", g);

    a_running_bank_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        cpg_gen_run[g] |-> cpg_bank_busy[cpg_gen_bank[g]])
    else $error("generator %0d reads a bank that is not shown busy", g);

    a_write_read_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        fsc_pulse_wr_en && cpg_gen_run[g] |-> cpg_gen_bank[g] != fsc_pulse_wr_bank)
    else $error("pulse store write to the bank that generator %0d reads", g);

    c_back_to_back :
    cover property (@(posedge clk) disable iff (!rst_n) cpg_gen_start[g] && cpg_gen_last[g]);
  end

  // ---------------------------------------------------------------------------
  // Pulse store writes
  // ---------------------------------------------------------------------------
  a_write_busy_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_pulse_wr_en |-> !cpg_bank_busy[fsc_pulse_wr_bank])
  else $error("pulse store write to a bank shown busy");

  c_all_running :
  cover property (@(posedge clk) disable iff (!rst_n) &cpg_gen_run);

endmodule
