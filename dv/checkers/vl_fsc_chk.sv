// ============================================================================
// vl_fsc_chk.sv : fair-share controller pulse path assertions
// ============================================================================
module vl_fsc_chk #(
    parameter integer NUM_CARRIERS = 8
) (
    input wire clk,
    input wire rst_n,

    input wire seq_frame_start,
    input wire seq_synth_req,
    input wire seq_commit_apply,
    input wire fsc_synth_done,
    input wire fsc_synth_busy,

    input wire       fsc_ctx_tag,
    input wire [1:0] fsc_ctx_active,
    input wire [1:0] fsc_ctx_bank,
    input wire       fsc_bank_sel,
    input wire       fsc_bank_valid,

    input wire                       fsc_pulse_wr_en,
    input wire                       fsc_pulse_wr_bank,
    input wire [                6:0] fsc_pulse_wr_addr,
    input wire [                1:0] cpg1_bank_busy,
    input wire [                1:0] cpg2_bank_busy,
    input wire [NUM_CARRIERS*16-1:0] fsc_weight
);

  `include "vl_defs.vh"

  localparam integer CHK_SYNTH_LIMIT = 3072;

  // ---------------------------------------------------------------------------
  // Request tracking
  // ---------------------------------------------------------------------------
  logic                            chk_armed;
  logic                            chk_ready;
  logic        [VL_PULSE_HALF-1:0] chk_written;
  int unsigned                     chk_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_armed   <= 1'b0;
      chk_ready   <= 1'b0;
      chk_written <= '0;
      chk_age     <= 0;
    end else begin
      if (seq_synth_req && !chk_armed) begin
        chk_armed   <= 1'b1;
        chk_written <= '0;
        chk_age     <= 0;
      end else if (chk_armed) begin
        chk_age <= chk_age + 1;
      end

      if (fsc_pulse_wr_en) begin
        chk_written[fsc_pulse_wr_addr] <= 1'b1;
      end

      if (fsc_synth_done) begin
        chk_armed <= 1'b0;
        chk_ready <= 1'b1;
      end else if (seq_frame_start && seq_commit_apply) begin
        chk_ready <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pulse store writes
  // ---------------------------------------------------------------------------
  a_wr_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_pulse_wr_en |-> (fsc_pulse_wr_bank != fsc_bank_sel))
  else $error("pulse tap written into the bank in force");

  a_wr_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_pulse_wr_en |-> !cpg1_bank_busy[fsc_pulse_wr_bank] && !cpg2_bank_busy[fsc_pulse_wr_bank])
  else $error("pulse tap written into a bank that a generator still holds");

  a_wr_in_synth :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_pulse_wr_en |-> fsc_synth_busy)
  else $error("pulse tap written outside a synthesis");

  a_wr_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_pulse_wr_en |-> !chk_written[fsc_pulse_wr_addr])
  else $error("pulse tap written twice in one synthesis");

  // ---------------------------------------------------------------------------
  // Synthesis handshake
  // ---------------------------------------------------------------------------
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_synth_done |-> chk_armed)
  else $error("synthesis done without an open request");

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_synth_done |=> !fsc_synth_done)
  else $error("synthesis done held for more than one cycle");

  a_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_synth_done |-> &chk_written)
  else $error("synthesis done before every tap was written");

  a_synth_time :
  assert property (@(posedge clk) disable iff (!rst_n) chk_armed |-> (chk_age < CHK_SYNTH_LIMIT))
  else $error("synthesis took longer than 3072 cycles");

  a_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_synth_req |-> !fsc_synth_busy && !chk_armed)
  else $error("synthesis requested while one is running");

  a_busy_on_req :
  assert property (@(posedge clk) disable iff (!rst_n) seq_synth_req |=> fsc_synth_busy)
  else $error("synthesis busy not raised by a request");

  a_apply_frame :
  assert property (@(posedge clk) disable iff (!rst_n) seq_commit_apply |-> seq_frame_start)
  else $error("commit applied away from a frame start");

  a_apply_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_commit_apply |-> chk_ready && !fsc_synth_busy)
  else $error("commit applied without a finished synthesis");

  // ---------------------------------------------------------------------------
  // Contexts and bank in force
  // ---------------------------------------------------------------------------
  a_tag_on_frame :
  assert property (@(posedge clk) disable iff (!rst_n) (fsc_ctx_tag != $past(
      fsc_ctx_tag
  )) |-> $past(
      seq_frame_start
  ))
  else $error("context tag changed away from a frame start");

  a_tag_flips :
  assert property (@(posedge clk) disable iff (!rst_n) seq_frame_start |=> (fsc_ctx_tag != $past(
      fsc_ctx_tag
  )))
  else $error("context tag did not flip at a frame start");

  a_ctx_bank :
  assert property (@(posedge clk) disable iff (!rst_n) fsc_ctx_bank[fsc_ctx_tag] == fsc_bank_sel)
  else $error("selected context names a bank other than the bank in force");

  a_ctx_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      fsc_ctx_active[fsc_ctx_tag] |-> fsc_bank_valid)
  else $error("selected context active on an invalid bank");

  a_bank_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n) (fsc_bank_sel != $past(
      fsc_bank_sel
  )) |-> $past(
      seq_frame_start && seq_commit_apply
  ))
  else $error("pulse bank swapped without a commit");

  a_weight_on_apply :
  assert property (@(posedge clk) disable iff (!rst_n) (fsc_weight != $past(
      fsc_weight
  )) |-> $past(
      seq_frame_start && seq_commit_apply
  ))
  else $error("weights changed without a commit");

endmodule
