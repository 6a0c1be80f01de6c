// ============================================================================
// vl_cap_chk.sv : capture handshake, read port, duration and delay checker
// ============================================================================
module vl_cap_chk #(
    parameter int CAP_DEPTH = 4096
) (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_cap_start,
    input logic [31:0] reg_cap_cfg,
    input logic        cap_busy,
    input logic        cap_rec_end,
    input logic        cap_done,
    input logic        cap_reject,
    input logic [ 3:0] cap_reason,
    input logic [31:0] cap_ginv,
    input logic [31:0] cap_energy,
    input logic [31:0] cap_power,
    input logic [15:0] cap_delay,
    input logic        nwt_cap_rd_en,
    input logic        reg_cap_rd_en,
    input logic        cap_rd_valid,
    input logic        cap_u_write,
    input logic        cap_f_write,
    input logic        farrow_y_wr_en,
    input logic        cap_farrow_go,
    input logic        cap_err_go,
    input logic        err_done,
    input logic [15:0] calc_gi_re,
    input logic [15:0] calc_gi_im,
    input logic [15:0] calc_gif_re,
    input logic [15:0] calc_gif_im,
    input logic [15:0] cap_d,
    input logic [15:0] cap_step,
    input logic [ 5:0] corr_lag,
    input logic        cap_corr_go,
    input logic        cap_corr_stop,
    input logic        corr_done
);

  `include "vl_defs.vh"

  // Recording and up to five passes over the capture (four fit passes and
  // the final pass) take about 6 * CAP_DEPTH cycles. The correlator,
  // PLANT_DELAY and the binary32 programs add less than 12,288. A second
  // final pass and its power program add less than CAP_DEPTH + 1024.
  localparam int CHK_BOUND = 6 * CAP_DEPTH + 12288;
  localparam int CHK_REPASS = CAP_DEPTH + 1024;
  localparam logic [3:0] CHK_REASON_MAX = 4'd6;
  localparam int CHK_PASSES = 4;
  localparam int CHK_STEP_LIMIT = 4096;  // 16 samples in Q8.8
  localparam int CHK_STEP_STOP = 4;
  // half a sample of fit, three clamped steps and the final step
  localparam int CHK_REACH = 3 * CHK_STEP_LIMIT + 128 + CHK_STEP_STOP;
  localparam logic signed [15:0] CHK_DELAY_MIN = -16'sd8192;  // d = -32
  localparam logic signed [15:0] CHK_DELAY_MAX = 16'sd8191;  // d = 32 - 1/256

  // ---------------------------------------------------------------------------
  // Open capture and its age
  // ---------------------------------------------------------------------------
  // A start may meet the end of the previous capture in the same cycle.
  logic chk_open;
  int   chk_age;
  logic chk_started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_open    <= 1'b0;
      chk_age     <= 0;
      chk_started <= 1'b0;
    end else begin
      chk_started <= 1'b1;
      if (seq_cap_start) begin
        chk_open <= 1'b1;
        chk_age  <= 0;
      end else if (cap_done || cap_reject) begin
        chk_open <= 1'b0;
      end else if (chk_open) begin
        chk_age <= chk_age + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One end per start
  // ---------------------------------------------------------------------------
  a_no_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_cap_start |-> !cap_busy && (!chk_open || cap_done || cap_reject))
  else $error("capture started while the previous one is running");

  a_one_end :
  assert property (@(posedge clk) disable iff (!rst_n) !(cap_done && cap_reject))
  else $error("capture ended with both done and reject");

  a_end_open :
  assert property (@(posedge clk) disable iff (!rst_n) (cap_done || cap_reject) |-> chk_open)
  else $error("done or reject without a capture");

  a_end_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cap_done || cap_reject) |=> !(cap_done || cap_reject))
  else $error("done or reject held for more than one cycle");

  int chk_finals;

  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_open |-> (chk_age < CHK_BOUND + ((chk_finals > 1) ? CHK_REPASS : 0)))
  else $error("capture ran past its cycle bound");

  // ---------------------------------------------------------------------------
  // End of recording
  // ---------------------------------------------------------------------------
  // The last raw sample is at the ADC port CHK_LAST_RAW + PLANT_DELAY cycles
  // after the start cycle, with PLANT_DELAY as CAP_CFG holds it in the start
  // cycle. The strobe comes once per capture, in that cycle, and the sample
  // is written in the next cycle as the last raw write.
  localparam int CHK_LAST_RAW = VL_ACT_TO_DAC - VL_CAP_RAW_PRE + CAP_DEPTH + VL_CAP_RAW_XTRA - 1;

  int chk_plant_delay;
  int chk_rec_ends;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_rec_ends <= 0;
    end else if (seq_cap_start) begin
      chk_plant_delay <= int'(reg_cap_cfg[9:0]);
      chk_rec_ends    <= 0;
    end else if (cap_rec_end) begin
      chk_rec_ends <= chk_rec_ends + 1;
    end
  end

  a_record_end_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_rec_end |-> cap_busy && !seq_cap_start && (chk_rec_ends == 0))
  else $error("end of recording outside a capture, or twice in one");

  a_record_end_seen :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cap_done || cap_reject) |-> (chk_rec_ends == 1))
  else $error("capture ended without exactly one end of recording");

  a_record_end_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_rec_end |-> (chk_age + 1 == CHK_LAST_RAW + chk_plant_delay))
  else $error("end of recording not at the last raw sample for PLANT_DELAY %0d", chk_plant_delay);

  a_record_end_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_rec_end |-> cap_f_write ##1 cap_f_write ##1 !cap_f_write)
  else $error("end of recording not one cycle before the last raw write");

  a_last_write_marked :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(cap_f_write) |-> $past(cap_rec_end, 2))
  else $error("last raw write without the end of recording one cycle before it");

  // ---------------------------------------------------------------------------
  // Interpolation passes and delay steps
  // ---------------------------------------------------------------------------
  // Once the first fit pass has started, d only moves at the end of a fit
  // pass, to d + t with t clamped and the sum saturated to the lag range. A
  // step t outside the stop band leads to another fit pass, except after the
  // fourth, which keeps its delay. A step inside it is the final step. The
  // final pass runs at the final delay and is the last pass of the capture.
  // calc_step holds t of the last fit pass until the next one ends.
  int          chk_passes;
  int          chk_step;
  int          chk_t;
  int          chk_d_now;
  int          chk_d_last;
  int          chk_d_start;
  int          chk_target;
  int          chk_final_target;
  logic        chk_t_small;
  logic        chk_stepping;
  logic        chk_settled;
  logic        chk_final;
  logic [15:0] chk_d_prev;
  logic [15:0] chk_d_fit;
  logic [15:0] chk_d_final;

  function automatic int chk_limit(int value, int low, int high);
    return (value < low) ? low : ((value > high) ? high : value);
  endfunction

  assign chk_d_now = int'($signed(cap_d));
  assign chk_d_last = int'($signed(chk_d_prev));
  assign chk_d_start = int'($signed(chk_d_fit));
  assign chk_step = chk_d_now - chk_d_last;
  assign chk_t = int'($signed(cap_step));
  assign chk_t_small = (chk_t <= CHK_STEP_STOP) && (chk_t >= -CHK_STEP_STOP);
  assign chk_target = chk_limit(
      chk_d_last + chk_limit(chk_t, -CHK_STEP_LIMIT, CHK_STEP_LIMIT), CHK_DELAY_MIN, CHK_DELAY_MAX
  );
  assign chk_final_target = chk_t_small ? chk_limit(
      chk_d_start + chk_t, CHK_DELAY_MIN, CHK_DELAY_MAX
  ) : chk_d_start;

  always_ff @(posedge clk) chk_d_prev <= cap_d;

  always_ff @(posedge clk) begin
    if (!rst_n || seq_cap_start) begin
      chk_passes   <= 0;
      chk_stepping <= 1'b0;
      chk_settled  <= 1'b0;
      chk_final    <= 1'b0;
    end else begin
      if (cap_farrow_go) begin
        chk_passes   <= chk_passes + 1;
        chk_stepping <= 1'b1;
        chk_d_fit    <= cap_d;
      end
      if (chk_stepping && (cap_d != chk_d_prev) && chk_t_small) chk_settled <= 1'b1;
      if (cap_err_go) begin
        chk_settled <= 1'b1;
        chk_final   <= 1'b1;
        chk_d_final <= cap_d;
      end
    end
  end

  a_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_farrow_go |-> (chk_passes < CHK_PASSES) && !chk_settled)
  else $error("more than %0d fit passes, or a fit pass after the final step", CHK_PASSES);

  a_final_last :
  assert property (@(posedge clk) disable iff (!rst_n) chk_final |-> !cap_farrow_go)
  else $error("a fit pass after the final pass");

  a_final_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_err_go |-> (chk_passes > 0) && !cap_farrow_go)
  else $error("final pass without a fit pass, or together with one");

  a_step_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_stepping && (cap_d != chk_d_prev)) |->
      ((chk_step <= CHK_STEP_LIMIT) && (chk_step >= -CHK_STEP_LIMIT) &&
       ((chk_step > CHK_STEP_STOP) || (chk_step < -CHK_STEP_STOP) ||
        (cap_d == CHK_DELAY_MIN) || (cap_d == CHK_DELAY_MAX) || chk_t_small)))
  else $error("delay step of %0d outside the clamp or inside the stop band", chk_step);

  a_step_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_stepping && (cap_d != chk_d_prev)) |->
      ((chk_d_now == chk_target) && !chk_settled && (chk_t_small || (chk_passes < CHK_PASSES))))
  else
    $error(
        "delay moved to %0d on a fitted step of %0d after %0d fit passes",
        chk_d_now,
        chk_t,
        chk_passes
    );

  // The final delay is d + t of the last fit pass when t is in the stop
  // band, and its d after a fourth fit pass otherwise.
  a_final_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_err_go |-> (chk_d_now == chk_final_target) && (chk_t_small || (chk_passes == CHK_PASSES)))
  else
    $error(
        "final delay %0d after %0d fit passes, the last at %0d with a step of %0d",
        chk_d_now,
        chk_passes,
        chk_d_start,
        chk_t
    );

  // ---------------------------------------------------------------------------
  // Gain of the final y
  // ---------------------------------------------------------------------------
  // Each final pass keeps its gi until its error sum is done. A second final
  // pass follows only when gi_f of the first misses that pass's gi by more
  // than one LSB in a component, and it runs at the same delay with gi taken
  // from gi_f. An accepted capture reports the gi of its last final pass,
  // within one LSB of gi_f of that pass.
  logic        chk_error_run;
  logic [31:0] chk_gi_pass;
  logic [31:0] chk_gi;
  logic        chk_gi_close;
  logic        chk_close_re;
  logic        chk_close_im;
  int          chk_delay_seen;
  int          chk_delay_final;

  function automatic logic chk_near(logic [15:0] value, logic [15:0] reference);
    int diff;
    diff = int'($signed(value)) - int'($signed(reference));
    return (diff <= 1) && (diff >= -1);
  endfunction

  assign chk_gi = {calc_gi_im, calc_gi_re};
  assign chk_close_re = chk_near(calc_gif_re, chk_gi_pass[15:0]);
  assign chk_close_im = chk_near(calc_gif_im, chk_gi_pass[31:16]);
  assign chk_gi_close = chk_close_re && chk_close_im;
  assign chk_delay_seen = int'($signed(cap_delay));
  assign chk_delay_final = int'($signed(chk_d_final));

  always_ff @(posedge clk) begin
    if (!rst_n || seq_cap_start) begin
      chk_finals    <= 0;
      chk_error_run <= 1'b0;
    end else begin
      if (cap_err_go) begin
        chk_finals    <= chk_finals + 1;
        chk_error_run <= 1'b1;
        chk_gi_pass   <= chk_gi;
      end else if (err_done) begin
        chk_error_run <= 1'b0;
      end
    end
  end

  a_gi_held :
  assert property (@(posedge clk) disable iff (!rst_n) chk_error_run |-> (chk_gi == chk_gi_pass))
  else $error("gi changed during a final pass");

  a_final_again :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cap_err_go && chk_final) |->
      ((chk_finals == 1) && !chk_gi_close && (chk_gi == {calc_gif_im, calc_gif_re}) &&
       (cap_d == chk_d_final)))
  else
    $error(
        "another final pass with gi %08x after gi_f %04x %04x, at delay %0d",
        chk_gi,
        calc_gif_im,
        calc_gif_re,
        chk_d_now
    );

  a_done_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_done |-> chk_final && (cap_delay == chk_d_final) && (cap_ginv == chk_gi_pass) &&
      chk_gi_close)
  else
    $error(
        "accepted capture at %0d with gi %08x, last final pass at %0d with gi %08x, gi_f %04x %04x",
        chk_delay_seen,
        cap_ginv,
        chk_delay_final,
        chk_gi_pass,
        calc_gif_im,
        calc_gif_re
    );

  // ---------------------------------------------------------------------------
  // Pass report
  // ---------------------------------------------------------------------------
  // +CAP_PASSES prints the fit and final passes of every capture as it ends,
  // with reason 0 for an accepted capture.
  logic chk_report;

  initial chk_report = $test$plusargs("CAP_PASSES");

  always_ff @(posedge clk) begin
    if (rst_n && chk_report && (cap_done || cap_reject))
      $display("cap_chk: capture ended at %0t after %0d cycles, %0d fit passes, %0d final passes, reason %0d",
               $time, chk_age + 1, chk_passes, chk_finals, cap_reason);
  end

  int chk_reach;

  assign chk_reach = int'($signed(cap_delay)) - (int'(corr_lag) - 32) * 256;

  a_delay_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_done |-> ((chk_reach <= CHK_REACH) && (chk_reach >= -CHK_REACH)))
  else $error("delay %0d beyond three steps from the coarse lag %0d", chk_reach, corr_lag);

  // ---------------------------------------------------------------------------
  // Busy
  // ---------------------------------------------------------------------------
  a_busy_rise :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cap_start |=> cap_busy)
  else $error("busy did not rise after the start");

  a_busy_open :
  assert property (@(posedge clk) disable iff (!rst_n) cap_busy |-> chk_open)
  else $error("busy without a capture");

  a_busy_end :
  assert property (@(posedge clk) disable iff (!rst_n) (cap_done || cap_reject) |-> !cap_busy)
  else $error("busy still high at the end of a capture");

  a_busy_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_open && !seq_cap_start && !(cap_done || cap_reject)) |-> cap_busy)
  else $error("busy dropped before the end of a capture");

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  a_reason_done :
  assert property (@(posedge clk) disable iff (!rst_n) cap_done |-> (cap_reason == '0))
  else $error("done with a reject reason");

  a_reason_reject :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_reject |-> ((cap_reason != '0) && (cap_reason <= CHK_REASON_MAX)))
  else $error("reject without a valid reason");

  a_delay_range :
  assert property (@(posedge clk) disable iff (!rst_n) cap_done |-> (($signed(
      cap_delay
  ) >= CHK_DELAY_MIN) && ($signed(
      cap_delay
  ) <= CHK_DELAY_MAX)))
  else $error("delay outside the lag range");

  a_results_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (chk_started && !cap_done) |-> ($stable(
      cap_ginv
  ) && $stable(
      cap_energy
  ) && $stable(
      cap_power
  ) && $stable(
      cap_delay
  )))
  else $error("results changed without cap_done");

  // ---------------------------------------------------------------------------
  // Correlator run
  // ---------------------------------------------------------------------------
  // The correlator starts during recording, once per capture, and its run
  // ends with its done or with the stop of a capture rejected at the end of
  // recording. It must be idle when the capture ends, or the next start
  // would be lost and a late done taken for the next capture's.
  logic chk_corr_run;
  int   chk_corr_starts;

  always_ff @(posedge clk) begin
    if (!rst_n) chk_corr_run <= 1'b0;
    else if (cap_corr_go) chk_corr_run <= 1'b1;
    else if (corr_done || cap_corr_stop) chk_corr_run <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || seq_cap_start) chk_corr_starts <= 0;
    else if (cap_corr_go) chk_corr_starts <= chk_corr_starts + 1;
  end

  a_corr_start :
  assert property (@(posedge clk) disable iff (!rst_n) cap_corr_go |-> cap_busy && !chk_corr_run)
  else $error("correlator started while it runs or outside a capture");

  a_corr_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_corr_go |-> (chk_corr_starts == 0) && (chk_rec_ends == 0))
  else $error("correlator started twice in a capture, or after the end of recording");

  a_corr_ran :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cap_done || cap_reject) |-> (chk_corr_starts == 1))
  else $error("capture ended with %0d correlator starts", chk_corr_starts);

  a_corr_done :
  assert property (@(posedge clk) disable iff (!rst_n) corr_done |-> chk_corr_run)
  else $error("correlator done without a run");

  a_corr_idle_end :
  assert property (@(posedge clk) disable iff (!rst_n) (cap_done || cap_reject) |-> !chk_corr_run)
  else $error("capture ended while the correlator runs");

  // ---------------------------------------------------------------------------
  // Memory ports
  // ---------------------------------------------------------------------------
  a_engine_idle :
  assert property (@(posedge clk) disable iff (!rst_n) nwt_cap_rd_en |-> !cap_busy)
  else $error("engine read while the capture unit is busy");

  a_window_answer :
  assert property (@(posedge clk) disable iff (!rst_n) reg_cap_rd_en |-> ##2 cap_rd_valid)
  else $error("window read not answered two cycles later");

  a_window_request :
  assert property (@(posedge clk) disable iff (!rst_n) cap_rd_valid |-> $past(reg_cap_rd_en, 2))
  else $error("window answer without a request");

  a_write_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cap_u_write || cap_f_write || farrow_y_wr_en) |-> cap_busy)
  else $error("capture memory written while idle");

endmodule
