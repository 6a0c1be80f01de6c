// ============================================================================
// vl_cap_chk.sv : capture handshake, read port, duration and delay checker
// ============================================================================
module vl_cap_chk #(
    parameter int CAP_DEPTH = 4096
) (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_cap_start,
    input logic        cap_busy,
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
    input logic [15:0] cap_d,
    input logic [ 5:0] corr_lag
);

  // Recording and up to five passes over the capture (four interpolation
  // passes and the error pass) take about 6 * CAP_DEPTH cycles. The
  // correlator, PLANT_DELAY and the binary32 programs add less than 12,288.
  localparam int CHK_BOUND = 6 * CAP_DEPTH + 12288;
  localparam logic [3:0] CHK_REASON_MAX = 4'd6;
  localparam int CHK_PASSES = 4;
  localparam int CHK_STEP_LIMIT = 4096;  // 16 samples in Q8.8
  localparam int CHK_STEP_STOP = 4;
  localparam int CHK_REACH = 3 * CHK_STEP_LIMIT + 128;  // half a sample of fit and three steps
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

  a_bound :
  assert property (@(posedge clk) disable iff (!rst_n) chk_open |-> (chk_age < CHK_BOUND))
  else $error("capture ran past its cycle bound");

  // ---------------------------------------------------------------------------
  // Interpolation passes and delay steps
  // ---------------------------------------------------------------------------
  // Once the first pass has started, d only moves by a clamped step that lies
  // outside the stop band, or to a saturation limit of the lag range.
  int          chk_passes;
  int          chk_step;
  logic        chk_stepping;
  logic [15:0] chk_d_prev;

  assign chk_step = int'($signed(cap_d)) - int'($signed(chk_d_prev));

  always_ff @(posedge clk) chk_d_prev <= cap_d;

  always_ff @(posedge clk) begin
    if (!rst_n || seq_cap_start) begin
      chk_passes   <= 0;
      chk_stepping <= 1'b0;
    end else if (cap_farrow_go) begin
      chk_passes   <= chk_passes + 1;
      chk_stepping <= 1'b1;
    end
  end

  a_passes :
  assert property (@(posedge clk) disable iff (!rst_n) cap_farrow_go |-> (chk_passes < CHK_PASSES))
  else $error("more than %0d interpolation passes in one capture", CHK_PASSES);

  a_step_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chk_stepping && (cap_d != chk_d_prev)) |->
      ((chk_step <= CHK_STEP_LIMIT) && (chk_step >= -CHK_STEP_LIMIT) &&
       ((chk_step > CHK_STEP_STOP) || (chk_step < -CHK_STEP_STOP) ||
        (cap_d == CHK_DELAY_MIN) || (cap_d == CHK_DELAY_MAX))))
  else $error("delay step of %0d outside the clamp or inside the stop band", chk_step);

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
