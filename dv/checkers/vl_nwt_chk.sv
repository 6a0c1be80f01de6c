// ============================================================================
// vl_nwt_chk.sv : step, bank and Gram bound checker for vl_nwt
// ============================================================================
module vl_nwt_chk #(
    parameter int DPD_ORDER  = 7,
    parameter int DPD_MEMORY = 4,
    parameter int CAP_DEPTH  = 4096
) (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_nwt_start,
    input logic        seq_nwt_reuse,
    input logic        seq_nwt_bank,
    input logic        seq_coef_committed,
    input logic        nwt_busy,
    input logic        nwt_done,
    input logic        nwt_fail,
    input logic        nwt_cap_rd_en,
    input logic [13:0] nwt_cap_rd_addr,
    input logic        nwt_coef_wr_en,
    input logic        nwt_coef_wr_bank,
    input logic        nwt_solve_start,
    input logic        nwt_solve_done,
    input logic        nwt_solve_fail
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Bounds
  // ---------------------------------------------------------------------------
  localparam int CHK_COLS = DPD_ORDER * DPD_MEMORY;
  localparam int CHK_ENTRIES = CHK_COLS * (CHK_COLS + 1) / 2 + CHK_COLS;
  localparam int CHK_PASSES = (CHK_ENTRIES + VL_NWT_MACS - 1) / VL_NWT_MACS;
  localparam int CHK_SAMPLES = CAP_DEPTH + VL_CAP_HIST;

  // Read pipeline, MAC array, carry fold and the write-back of the last pass
  localparam int CHK_PIPE_MARGIN = 64;
  localparam int CHK_GRAM_BOUND = CHK_PASSES * CHK_SAMPLES + CHK_PIPE_MARGIN;

  // Solver done to the last candidate write and the done pulse
  localparam int CHK_CAND_MARGIN = 24;
  localparam int CHK_CAND_BOUND = CHK_COLS + CHK_CAND_MARGIN;

  // ---------------------------------------------------------------------------
  // Step tracking
  // ---------------------------------------------------------------------------
  logic chk_open;
  logic chk_in_gram;
  logic chk_solving;
  logic chk_solved;
  logic chk_failed;
  int   chk_gram_cycles;
  int   chk_cand_cycles;
  int   chk_writes;
  logic chk_accept;

  assign chk_accept = seq_nwt_start && !nwt_busy;

  // Cleared synchronously, because rst_n also feeds every disable iff and a
  // second asynchronous use draws a lint warning.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_open        <= 1'b0;
      chk_in_gram     <= 1'b0;
      chk_solving     <= 1'b0;
      chk_solved      <= 1'b0;
      chk_failed      <= 1'b0;
      chk_gram_cycles <= 0;
      chk_cand_cycles <= 0;
      chk_writes      <= 0;
    end else if (chk_accept) begin
      chk_open        <= 1'b1;
      chk_in_gram     <= !seq_nwt_reuse;
      chk_solving     <= 1'b0;
      chk_solved      <= seq_nwt_reuse;
      chk_failed      <= 1'b0;
      chk_gram_cycles <= 0;
      chk_cand_cycles <= 0;
      chk_writes      <= 0;
    end else begin
      if (nwt_done) chk_open <= 1'b0;
      if (nwt_solve_start) chk_in_gram <= 1'b0;
      if (nwt_solve_start) chk_solving <= 1'b1;
      if (chk_solving && nwt_solve_done) chk_solving <= 1'b0;
      if (chk_in_gram) chk_gram_cycles <= chk_gram_cycles + 1;
      if (chk_solving && nwt_solve_done && !nwt_solve_fail) chk_solved <= 1'b1;
      if (chk_solving && nwt_solve_done && nwt_solve_fail) chk_failed <= 1'b1;
      if (chk_solved && chk_open) chk_cand_cycles <= chk_cand_cycles + 1;
      if (nwt_coef_wr_en) chk_writes <= chk_writes + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Start, busy and done
  // ---------------------------------------------------------------------------
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_nwt_start |-> !nwt_busy)
  else $error("Newton step started while the previous step is running");

  a_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) chk_accept |=> nwt_busy)
  else $error("engine not busy after a start");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) nwt_done |-> chk_open && nwt_busy)
  else $error("done without an open step");

  a_busy_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(nwt_busy) |-> $past(nwt_done))
  else $error("busy fell without a done");

  a_busy_only_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) nwt_busy |-> chk_open)
  else $error("busy outside a step");

  a_fail_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) nwt_fail |-> nwt_done)
  else $error("fail without done");

  a_fail_from_solver :
  assert property (@(posedge clk) disable iff (!rst_n) nwt_done |-> (nwt_fail == chk_failed))
  else $error("step result differs from the solver result");

  a_solve_start_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      nwt_solve_start |-> chk_in_gram && !chk_solving)
  else $error("solver started outside the end of the Gram phase");

  // ---------------------------------------------------------------------------
  // Capture reads
  // ---------------------------------------------------------------------------
  a_cap_read_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) nwt_cap_rd_en |-> nwt_busy && chk_in_gram)
  else $error("capture read outside the Gram phase of a step");

  a_cap_read_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      nwt_cap_rd_en |-> (int'(nwt_cap_rd_addr) < CHK_SAMPLES))
  else $error("capture read beyond the recorded samples");

  a_gram_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_in_gram |-> (chk_gram_cycles <= CHK_GRAM_BOUND))
  else $error("Gram phase longer than its pass bound");

  // ---------------------------------------------------------------------------
  // Candidate writes
  // ---------------------------------------------------------------------------
  a_write_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) nwt_coef_wr_en |-> nwt_busy && chk_solved)
  else $error("coefficient write outside the candidate phase");

  a_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_open && chk_solved) |-> (seq_nwt_bank != seq_coef_committed))
  else $error("sequencer names the committed bank as the candidate bank");

  a_write_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      nwt_coef_wr_en |-> (nwt_coef_wr_bank != seq_coef_committed))
  else $error("candidate written into the committed bank");

  a_write_names_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      nwt_coef_wr_en |-> (nwt_coef_wr_bank == $past(seq_nwt_bank)))
  else $error("candidate written into a bank other than the one the sequencer named");

  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      nwt_done |-> (chk_writes == (nwt_fail ? 0 : CHK_COLS)))
  else $error("candidate write count differs from the column count");

  a_cand_bound :
  assert property (@(posedge clk) disable iff (!rst_n) chk_cand_cycles <= CHK_CAND_BOUND)
  else $error("candidate phase longer than its bound");

endmodule
