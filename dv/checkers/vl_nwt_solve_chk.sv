// ============================================================================
// vl_nwt_solve_chk.sv : bound assertions for the LDL^H solver
// ============================================================================
module vl_nwt_solve_chk #(
    parameter int NUM_COLS = 28
) (
    clk,
    rst_n,
    solve_start,
    solve_busy,
    solve_done,
    solve_fail,
    solve_r_rd_en,
    solve_r_rd_addr,
    solve_g_rd_en,
    solve_g_rd_addr,
    solve_step_wr_en,
    solve_step_wr_index,
    solve_main_s0,
    solve_main_s25,
    solve_vector_s0,
    solve_index_s25,
    solve_main_line,
    solve_index_line,
    solve_flag_line,
    solve_b_acc,
    solve_w_acc,
    solve_y_sol,
    solve_y_aux
);

  `include "vl_defs.vh"

  // Stage layout of vl_nwt_solve
  localparam int CHK_TRI = NUM_COLS * (NUM_COLS + 1) / 2;
  localparam int CHK_IDX_W = $clog2(NUM_COLS);
  localparam int CHK_WB = 3 + 3 * VL_FP_MUL_LAT + 2 * VL_FP_ADD_LAT;
  localparam int CHK_BASE = CHK_WB - VL_FP_ADD_LAT - 2;
  localparam int CHK_ROOT = 2 + VL_FP_RSQRT_LAT;
  localparam int CHK_INDEX_LEN = (CHK_WB > CHK_ROOT) ? CHK_WB : CHK_ROOT;
  localparam int CHK_FLAG_W = 4;
  localparam int CHK_FL_FINAL = 3;
  localparam int CHK_ACC_GAP = CHK_WB - CHK_BASE + 1;
  localparam int CHK_CHAIN_GAP = CHK_WB + 1;
  localparam int CHK_PORT_IDX_W = 6;
  localparam int CHK_INDEX_SPAN = 1 << CHK_PORT_IDX_W;
  localparam logic [VL_NWT_TRI_AW-1:0] CHK_TRI_END = VL_NWT_TRI_AW'(CHK_TRI);
  localparam logic [CHK_PORT_IDX_W-1:0] CHK_COLS_END = CHK_PORT_IDX_W'(NUM_COLS);

  input logic clk;
  input logic rst_n;
  input logic solve_start;
  input logic solve_busy;
  input logic solve_done;
  input logic solve_fail;
  input logic solve_r_rd_en;
  input logic [VL_NWT_TRI_AW-1:0] solve_r_rd_addr;
  input logic solve_g_rd_en;
  input logic [CHK_PORT_IDX_W-1:0] solve_g_rd_addr;
  input logic solve_step_wr_en;
  input logic [CHK_PORT_IDX_W-1:0] solve_step_wr_index;
  input logic solve_main_s0;
  input logic solve_main_s25;
  input logic [CHK_IDX_W-1:0] solve_vector_s0;
  input logic [CHK_IDX_W-1:0] solve_index_s25;
  input logic [CHK_WB-1:0] solve_main_line;
  input logic [CHK_INDEX_LEN*CHK_IDX_W-1:0] solve_index_line;
  input logic [CHK_WB*CHK_FLAG_W-1:0] solve_flag_line;
  input logic solve_b_acc;
  input logic solve_w_acc;
  input logic solve_y_sol;
  input logic solve_y_aux;

  // ---------------------------------------------------------------------------
  // Cycle bound of one solve
  // ---------------------------------------------------------------------------
  // Follows the phase schedule with every pass padded to its spacing and a
  // drain of the longest side path after every phase.
  function automatic int chk_bound(int n);
    int drain;
    int cycles;
    drain  = CHK_ROOT + 4;
    cycles = 4 * (n + 1 + drain);
    cycles += CHK_TRI + n + drain;
    for (int row = 0; row < n; row++) begin
      cycles += row + 1 + drain;
      cycles += (row + 1) * ((n - row > CHK_ACC_GAP) ? n - row + 1 : CHK_ACC_GAP) + drain;
      cycles += 2 + VL_FP_RECIP_LAT + drain;
      cycles += n - row + 1 + drain;
    end
    for (int round = 0; round < 2; round++) begin
      cycles += 2 * (n + 1 + drain);
      cycles += 2 * ((n - 1) * ((n > CHK_CHAIN_GAP) ? n + 1 : CHK_CHAIN_GAP) + drain);
    end
    cycles += n * ((n > CHK_ACC_GAP) ? n + 1 : CHK_ACC_GAP) + drain;
    cycles += 3 * (n + 1 + drain);
    return cycles;
  endfunction

  localparam int CHK_BOUND = chk_bound(NUM_COLS);

  // ---------------------------------------------------------------------------
  // Solve bookkeeping
  // ---------------------------------------------------------------------------
  int                        chk_cycles;
  int                        chk_writes;
  logic [CHK_INDEX_SPAN-1:0] chk_written;

  // Cleared on the clock, because the assertions already sample rst_n as data
  always_ff @(posedge clk) begin
    if (!rst_n || (solve_start && !solve_busy)) begin
      chk_cycles  <= 0;
      chk_writes  <= 0;
      chk_written <= '0;
    end else begin
      if (solve_busy) chk_cycles <= chk_cycles + 1;
      if (solve_step_wr_en) begin
        chk_writes <= chk_writes + 1;
        chk_written[solve_step_wr_index] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Start, busy and done
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) solve_start |-> !solve_busy)
  else $error("solve start while a solve is running");

  a_busy_rise :
  assert property (@(posedge clk) disable iff (!rst_n) (solve_start && !solve_busy) |=> solve_busy)
  else $error("busy did not rise after start");

  a_busy_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(solve_busy) |-> $past(solve_start))
  else $error("busy rose without a start");

  a_busy_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (solve_busy && !solve_done) |=> solve_busy)
  else $error("busy fell before done");

  a_busy_fall :
  assert property (@(posedge clk) disable iff (!rst_n) solve_done |=> !solve_busy)
  else $error("busy still high after done");

  a_done_in_solve :
  assert property (@(posedge clk) disable iff (!rst_n) solve_done |-> solve_busy)
  else $error("done outside a solve");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) solve_done |=> !solve_done)
  else $error("done longer than one cycle");

  a_fail_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) solve_fail |-> solve_done)
  else $error("fail without done");

  a_cycle_bound :
  assert property (@(posedge clk) disable iff (!rst_n) solve_busy |-> (chk_cycles <= CHK_BOUND))
  else $error("solve ran past its cycle bound");

  // ---------------------------------------------------------------------------
  // Reads and step writes
  // ---------------------------------------------------------------------------
  a_read_in_solve :
  assert property (@(posedge clk) disable iff (!rst_n)
      (solve_r_rd_en || solve_g_rd_en) |-> solve_busy)
  else $error("Gram or gradient read outside a solve");

  a_gram_range :
  assert property (@(posedge clk) disable iff (!rst_n) solve_r_rd_en |-> (solve_r_rd_addr < CHK_TRI_END))
  else $error("Gram read beyond the packed triangle");

  a_grad_range :
  assert property (@(posedge clk) disable iff (!rst_n) solve_g_rd_en |-> (solve_g_rd_addr < CHK_COLS_END))
  else $error("gradient read beyond the last column");

  a_step_in_solve :
  assert property (@(posedge clk) disable iff (!rst_n) solve_step_wr_en |-> solve_busy)
  else $error("step write outside a solve");

  a_step_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      solve_step_wr_en |-> (solve_step_wr_index < CHK_COLS_END))
  else $error("step index beyond the last column");

  a_step_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      solve_step_wr_en |-> !chk_written[solve_step_wr_index])
  else $error("step entry written twice in one solve");

  a_step_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      (solve_done && !solve_fail) |-> (&chk_written[NUM_COLS-1:0]))
  else $error("solve done with a step entry missing");

  a_step_none :
  assert property (@(posedge clk) disable iff (!rst_n)
      (solve_done && solve_fail) |-> ((chk_writes == 0) && !solve_step_wr_en))
  else $error("failed solve wrote a step");

  // ---------------------------------------------------------------------------
  // Pipeline hazards
  // ---------------------------------------------------------------------------
  logic chk_acc_clash;
  logic chk_chain_clash;

  always_comb begin
    chk_acc_clash = 1'b0;
    for (int stage = CHK_BASE + 1; stage <= CHK_WB; stage++) begin
      if (solve_main_line[stage-1] &&
          (solve_index_line[(stage-1)*CHK_IDX_W+:CHK_IDX_W] == solve_index_s25)) begin
        chk_acc_clash = 1'b1;
      end
    end
  end

  always_comb begin
    chk_chain_clash = 1'b0;
    for (int stage = 1; stage <= CHK_WB; stage++) begin
      if (solve_main_line[stage-1] && solve_flag_line[(stage-1)*CHK_FLAG_W+CHK_FL_FINAL] &&
          (solve_index_line[(stage-1)*CHK_IDX_W+:CHK_IDX_W] == solve_vector_s0)) begin
        chk_chain_clash = 1'b1;
      end
    end
  end

  a_acc_hazard :
  assert property (@(posedge clk) disable iff (!rst_n)
      (solve_main_s25 && solve_b_acc && solve_w_acc) |-> !chk_acc_clash)
  else $error("accumulator read while a write to the same entry is in flight");

  a_chain_hazard :
  assert property (@(posedge clk) disable iff (!rst_n)
      (solve_main_s0 && (solve_y_sol || solve_y_aux)) |-> !chk_chain_clash)
  else $error("pass scalar read before the previous pass wrote it");

endmodule
