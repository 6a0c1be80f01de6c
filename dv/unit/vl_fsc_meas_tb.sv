// ============================================================================
// vl_fsc_meas_tb.sv : unit testbench of the share measurement
// ============================================================================
module vl_fsc_meas_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int NUM_CARRIERS = 8;

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Timing and sizes
  // ---------------------------------------------------------------------------
  // Slot s is at the pass-2 output in the cycle that ends with edge s + 401.
  localparam int TB_LEAD = VL_CAP_LEAD + 1;
  localparam int TB_DONE_LIMIT = VL_CAP_LEAD + 256;
  localparam int TB_SLOTS = 1 << 16;
  localparam int TB_MIN_FRAMES = 20;

  localparam longint TB_CIC_MOD = longint'(1) << VL_FSC_CIC_W;
  localparam longint TB_CIC_MASK = TB_CIC_MOD - 1;

  // Run plan, in cycles from the end of reset
  localparam int TB_LOG2_A_AT = 6500;  // 10 to 12 inside a frame
  localparam int TB_LOG2_B_AT = 24576 + 150;  // 12 to 10 inside the lead of a frame
  localparam int TB_LOG2_C_AT = 28100;  // 10 to 11
  localparam int TB_RESET_AT = 33400;  // inside a 2,048-slot frame
  localparam int TB_RUN2_END = 9000;

  // ---------------------------------------------------------------------------
  // Clock and unit under test
  // ---------------------------------------------------------------------------
  `include "vl_unit_tb.svh"

  logic rst_n;

  logic                       seq_frame_start;
  logic [                4:0] reg_frame_log2;
  logic [               15:0] cpg_y_i;
  logic [               15:0] cpg_y_q;
  logic [               17:0] cpg_r_i;
  logic [               17:0] cpg_r_q;
  logic [NUM_CARRIERS*32-1:0] reg_act_freq;
  logic [ NUM_CARRIERS*2-1:0] reg_act_class;
  logic [   NUM_CARRIERS-1:0] reg_act_enable;
  logic                       meas_done;
  logic [NUM_CARRIERS*48-1:0] meas_acc_x;
  logic [NUM_CARRIERS*48-1:0] meas_acc_r;
  logic [   NUM_CARRIERS-1:0] meas_enable;
  logic [ NUM_CARRIERS*2-1:0] meas_class;
  logic [                4:0] meas_log2;

  vl_fsc_meas #(
      .NUM_CARRIERS(NUM_CARRIERS)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_frame_start(seq_frame_start),
      .reg_frame_log2 (reg_frame_log2),
      .cpg_y_i        (cpg_y_i),
      .cpg_y_q        (cpg_y_q),
      .cpg_r_i        (cpg_r_i),
      .cpg_r_q        (cpg_r_q),
      .reg_act_freq   (reg_act_freq),
      .reg_act_class  (reg_act_class),
      .reg_act_enable (reg_act_enable),
      .meas_done      (meas_done),
      .meas_acc_x     (meas_acc_x),
      .meas_acc_r     (meas_acc_r),
      .meas_enable    (meas_enable),
      .meas_class     (meas_class),
      .meas_log2      (meas_log2)
  );

  // ---------------------------------------------------------------------------
  // Reference tables and slot store
  // ---------------------------------------------------------------------------
  int tb_cos[1024];
  int tb_sin[1024];

  int tb_x_re[TB_SLOTS];
  int tb_x_im[TB_SLOTS];
  int tb_rs_re[TB_SLOTS];
  int tb_rs_im[TB_SLOTS];

  // Stimulus coverage: saturated removed samples and saturated filter outputs
  int tb_rs_saturated = 0;
  int tb_out_saturated = 0;

  function automatic int tb_round(real value);
    if (value >= 0.0) return int'($floor(value + 0.5));
    return -int'($floor(-value + 0.5));
  endfunction

  function automatic int tb_sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  initial begin
    for (int i = 0; i < 1024; i++) begin
      tb_cos[i] = tb_round(16384.0 * $cos(2.0 * 3.14159265358979323846 * i / 1024.0));
      tb_sin[i] = tb_round(16384.0 * $sin(2.0 * 3.14159265358979323846 * i / 1024.0));
    end
  end

  // ---------------------------------------------------------------------------
  // Reference measurement, one carrier and one signal
  // ---------------------------------------------------------------------------
  function automatic longint tb_signed38(longint value);
    if (value[VL_FSC_CIC_W-1]) return value - TB_CIC_MOD;
    return value;
  endfunction

  function automatic longint tb_ref_sum(int start, int stop, logic [31:0] freq, int cls,
                                        bit removed);
    longint i1_re = 0, i2_re = 0, i3_re = 0, i1_im = 0, i2_im = 0, i3_im = 0;
    longint z_re_prev = 0, c1_re_prev = 0, c2_re_prev = 0;
    longint z_im_prev = 0, c1_im_prev = 0, c2_im_prev = 0;
    longint c1_re, c2_re, c3_re, c1_im, c2_im, c3_im;
    longint acc = 0;
    int decim = 1 << (7 - cls);
    int shift = 3 * (7 - cls);

    for (int j = 0; j < stop - start; j++) begin
      int n = start + j;
      longint theta = (longint'(j) * longint'({32'd0, freq})) & 64'hFFFF_FFFF;
      int idx = int'(((theta + (longint'(1) << 21)) >> 22) % 1024);
      longint s_re = removed ? tb_rs_re[n] : tb_x_re[n];
      longint s_im = removed ? tb_rs_im[n] : tb_x_im[n];
      longint a_re = (s_re * tb_cos[idx] + s_im * tb_sin[idx]) >>> 14;
      longint a_im = (s_im * tb_cos[idx] - s_re * tb_sin[idx]) >>> 14;

      i1_re = (i1_re + a_re) & TB_CIC_MASK;
      i2_re = (i2_re + i1_re) & TB_CIC_MASK;
      i3_re = (i3_re + i2_re) & TB_CIC_MASK;
      i1_im = (i1_im + a_im) & TB_CIC_MASK;
      i2_im = (i2_im + i1_im) & TB_CIC_MASK;
      i3_im = (i3_im + i2_im) & TB_CIC_MASK;

      if ((j + 1) % decim == 0) begin
        int o_re, o_im;
        c1_re = (i3_re - z_re_prev) & TB_CIC_MASK;
        c2_re = (c1_re - c1_re_prev) & TB_CIC_MASK;
        c3_re = (c2_re - c2_re_prev) & TB_CIC_MASK;
        c1_im = (i3_im - z_im_prev) & TB_CIC_MASK;
        c2_im = (c1_im - c1_im_prev) & TB_CIC_MASK;
        c3_im = (c2_im - c2_im_prev) & TB_CIC_MASK;
        z_re_prev = i3_re;
        c1_re_prev = c1_re;
        c2_re_prev = c2_re;
        z_im_prev = i3_im;
        c1_im_prev = c1_im;
        c2_im_prev = c2_im;

        o_re = tb_sat16(tb_signed38(c3_re) >>> shift);
        o_im = tb_sat16(tb_signed38(c3_im) >>> shift);
        if (j >= VL_FSC_SETTLE) begin
          acc += longint'(o_re) * o_re + longint'(o_im) * o_im;
          if (o_re != (tb_signed38(c3_re) >>> shift) || o_im != (tb_signed38(c3_im) >>> shift))
            tb_out_saturated++;
        end
      end
    end
    return acc;
  endfunction

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------
  typedef struct {
    int                         start;
    int                         stop;
    logic [4:0]                 log2;
    logic [NUM_CARRIERS*32-1:0] freq;
    logic [NUM_CARRIERS*2-1:0]  cls;
    logic [NUM_CARRIERS-1:0]    enable;
  } tb_frame_t;

  tb_frame_t tb_open;
  tb_frame_t tb_pending         [$];

  int        cyc;
  bit        running;

  int        frames_checked = 0;
  int        sum_errors = 0;
  int        field_errors = 0;
  int        timing_errors = 0;
  int        reset_errors = 0;
  int        nonzero_sums = 0;

  function automatic void tb_check_frame(tb_frame_t fr, int done_cycle);
    if (done_cycle <= fr.stop + VL_CAP_LEAD || done_cycle > fr.stop + TB_DONE_LIMIT) begin
      timing_errors++;
      $error("frame %0d..%0d: meas_done in cycle %0d", fr.start, fr.stop - 1, done_cycle);
    end

    if (meas_enable !== fr.enable || meas_class !== fr.cls || meas_log2 !== fr.log2) begin
      field_errors++;
      $error("frame %0d: enable %b class %h log2 %0d, expected %b %h %0d", fr.start, meas_enable,
             meas_class, meas_log2, fr.enable, fr.cls, fr.log2);
    end

    for (int c = 0; c < NUM_CARRIERS; c++) begin
      longint exp_x = 0, exp_r = 0;
      if (fr.enable[c]) begin
        exp_x = tb_ref_sum(fr.start, fr.stop, fr.freq[32*c+:32], int'(fr.cls[2*c+:2]), 1'b0);
        exp_r = tb_ref_sum(fr.start, fr.stop, fr.freq[32*c+:32], int'(fr.cls[2*c+:2]), 1'b1);
      end
      if (exp_x != 0) nonzero_sums++;
      if (exp_r != 0) nonzero_sums++;
      if (meas_acc_x[48*c+:48] !== exp_x[47:0] || meas_acc_r[48*c+:48] !== exp_r[47:0]) begin
        sum_errors++;
        $error("frame %0d carrier %0d class %0d: A_x %0d A_r %0d, expected %0d %0d", fr.start, c,
               fr.cls[2*c+:2], meas_acc_x[48*c+:48], meas_acc_r[48*c+:48], exp_x, exp_r);
      end
    end
    frames_checked++;
  endfunction

  // Every completed frame must report once, in order, inside its window.
  always @(negedge clk) begin
    if (rst_n !== 1'b1) begin
      if (meas_done !== 1'b0 || meas_acc_x !== '0 || meas_acc_r !== '0) begin
        reset_errors++;
        $error("outputs not cleared in reset");
      end
    end else if (running) begin
      if (meas_done === 1'b1) begin
        if (tb_pending.size() == 0) begin
          timing_errors++;
          $error("meas_done in cycle %0d without a completed frame", cyc);
        end else begin
          tb_check_frame(tb_pending.pop_front(), cyc);
        end
      end else if (meas_done !== 1'b0) begin
        timing_errors++;
        $error("meas_done unknown in cycle %0d", cyc);
      end
      if (tb_pending.size() != 0 && cyc > tb_pending[0].stop + TB_DONE_LIMIT) begin
        timing_errors++;
        $error("frame %0d..%0d reported no meas_done", tb_pending[0].start, tb_pending[0].stop - 1);
        void'(tb_pending.pop_front());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int tb_mode;
  int tb_mode_left;
  int tb_tone_car;
  int tb_amp;
  bit tb_cfg_change;

  function automatic int tb_rand16();
    return int'($signed(16'($urandom())));
  endfunction

  logic [NUM_CARRIERS*32-1:0] tb_freq;
  logic [ NUM_CARRIERS*2-1:0] tb_class;
  logic [   NUM_CARRIERS-1:0] tb_enable;

  // The fixed set has every class twice, negative words and one carrier off.
  function automatic void tb_new_config(bit fixed);
    for (int c = 0; c < NUM_CARRIERS; c++) begin
      if (fixed) begin
        tb_freq[32*c+:32] = 32'(c - 4) * 32'h0C00_0000 + 32'h0040_1234;
        tb_class[2*c+:2]  = 2'(c % 4);
        tb_enable[c]      = (c != 5);
      end else begin
        tb_freq[32*c+:32] = $urandom();
        if ($urandom_range(0, 3) == 0) tb_freq[32*c+:32] = 32'($signed(13'($urandom())));
        tb_class[2*c+:2] = 2'($urandom_range(0, 3));
        tb_enable[c]     = ($urandom_range(0, 4) != 0);
      end
    end
    reg_act_freq   <= tb_freq;
    reg_act_class  <= tb_class;
    reg_act_enable <= tb_enable;
  endfunction

  // Builds the pass-2 output of slot s with y + r equal to the CFR input x.
  task automatic tb_make_slot(int s, output logic [15:0] y_i, output logic [15:0] y_q,
                              output logic [17:0] r_i, output logic [17:0] r_q);
    int x_re, x_im, u_re, u_im;
    real phase;

    if (tb_mode_left == 0) begin
      tb_mode      = $urandom_range(0, 5);
      tb_mode_left = $urandom_range(64, 700);
      tb_tone_car  = $urandom_range(0, NUM_CARRIERS - 1);
      tb_amp       = $urandom_range(2000, 32767);
    end
    tb_mode_left--;

    phase = 2.0 * 3.14159265358979323846 * real'(tb_freq[32*tb_tone_car+:32]) *
        real'(s) / 4294967296.0;

    case (tb_mode)
      // wideband input, small removal
      0: begin
        x_re = tb_rand16();
        x_im = tb_rand16();
        u_re = tb_sat16(x_re - $urandom_range(0, 2000) + 1000);
        u_im = tb_sat16(x_im - $urandom_range(0, 2000) + 1000);
      end
      // removal beyond 16 bits
      1: begin
        x_re = tb_rand16();
        x_im = tb_rand16();
        u_re = tb_rand16();
        u_im = tb_rand16();
      end
      // invalid slots
      2: begin
        x_re = 0;
        x_im = 0;
        u_re = 0;
        u_im = 0;
      end
      // carrier tone, small removal
      3: begin
        x_re = tb_round(tb_amp * $cos(phase));
        x_im = tb_round(tb_amp * $sin(phase));
        u_re = tb_sat16(x_re - $urandom_range(0, 64) + 32);
        u_im = tb_sat16(x_im - $urandom_range(0, 64) + 32);
      end
      // full-scale square tone, saturates the scaled outputs
      4: begin
        x_re = ($cos(phase) >= 0.0) ? 32767 : -32768;
        x_im = ($sin(phase) >= 0.0) ? 32767 : -32768;
        u_re = -x_re / 2;
        u_im = tb_rand16();
      end
      // removal as a carrier tone
      default: begin
        x_re = tb_rand16() / 4;
        x_im = tb_rand16() / 4;
        u_re = tb_sat16(x_re - tb_round(tb_amp * $cos(phase)));
        u_im = tb_sat16(x_im - tb_round(tb_amp * $sin(phase)));
      end
    endcase

    tb_x_re[s]  = x_re;
    tb_x_im[s]  = x_im;
    tb_rs_re[s] = tb_sat16(x_re - u_re);
    tb_rs_im[s] = tb_sat16(x_im - u_im);
    if (tb_rs_re[s] != x_re - u_re || tb_rs_im[s] != x_im - u_im) tb_rs_saturated++;
    y_i = 16'(u_re);
    y_q = 16'(u_im);
    r_i = 18'(x_re - u_re);
    r_q = 18'(x_im - u_im);
  endtask

  // Drives the inputs of cycle k. A frame start in cycle k - 1 applies the
  // carrier settings at edge k - 1, so they hold from cycle k on.
  task automatic tb_drive(int k, int log2);
    logic [19:0] mask;
    logic [15:0] y_i, y_q;
    logic [17:0] r_i, r_q;

    if (seq_frame_start) begin
      tb_open.stop = k;
      tb_pending.push_back(tb_open);
      if (tb_cfg_change) tb_new_config(1'b0);
      tb_open.start  = k;
      tb_open.log2   = reg_frame_log2;
      tb_open.freq   = tb_freq;
      tb_open.cls    = tb_class;
      tb_open.enable = tb_enable;
    end

    reg_frame_log2 <= 5'(log2);
    mask = ~(20'hFFFFF << log2);
    seq_frame_start <= ((20'(k) & mask) == mask);
    tb_cfg_change = ($urandom_range(0, 1) == 1);

    if (k >= TB_LEAD) begin
      tb_make_slot(k - TB_LEAD, y_i, y_q, r_i, r_q);
    end else begin
      int x_re = tb_rand16(), x_im = tb_rand16(), u_re = tb_rand16(), u_im = tb_rand16();
      y_i = 16'(u_re);
      y_q = 16'(u_im);
      r_i = 18'(x_re - u_re);
      r_q = 18'(x_im - u_im);
    end
    cpg_y_i <= y_i;
    cpg_y_q <= y_q;
    cpg_r_i <= r_i;
    cpg_r_q <= r_q;
  endtask

  // The settings of frame 0 are those present at the end of reset.
  task automatic tb_reset(int log2, bit fixed);
    running = 1'b0;
    rst_n <= 1'b0;
    seq_frame_start <= 1'b0;
    reg_frame_log2 <= 5'(log2);
    tb_new_config(fixed);
    repeat (5) @(posedge clk);
    tb_pending.delete();
    rst_n <= 1'b1;
    tb_open.start  = 0;
    tb_open.log2   = 5'(log2);
    tb_open.freq   = tb_freq;
    tb_open.cls    = tb_class;
    tb_open.enable = tb_enable;
    tb_mode_left   = 0;
    tb_cfg_change  = 1'b0;
    running        = 1'b1;
  endtask

  task automatic tb_run(int cycles, int log2_first, int change_at[3], int change_to[3]);
    int log2 = log2_first;
    for (int k = 0; k < cycles; k++) begin
      cyc = k;
      for (int i = 0; i < 3; i++) if (k == change_at[i]) log2 = change_to[i];
      tb_drive(k, log2);
      @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  int reset_pending;

  initial begin
    int change_at[3];
    int change_to[3];

    rst_n           = 1'b0;
    running         = 1'b0;
    seq_frame_start = 1'b0;
    cpg_y_i         = '0;
    cpg_y_q         = '0;
    cpg_r_i         = '0;
    cpg_r_q         = '0;

    // Run 1: 1,024, 4,096, 1,024 and 2,048-slot frames, stopped by a reset
    tb_reset(10, 1'b1);
    change_at = '{TB_LOG2_A_AT, TB_LOG2_B_AT, TB_LOG2_C_AT};
    change_to = '{12, 10, 11};
    tb_run(TB_RESET_AT, 10, change_at, change_to);

    // The frame cut by the reset must never report.
    reset_pending = tb_pending.size();
    tb_result("fsc_meas_before_reset", frames_checked >= 10 && reset_pending == 0, $sformatf(
              "%0d frames checked, %0d pending", frames_checked, reset_pending));

    // Run 2: from reset in mid-frame with new settings
    tb_reset(10, 1'b0);
    change_at = '{-1, -1, -1};
    change_to = '{10, 10, 10};
    tb_run(TB_RUN2_END, 10, change_at, change_to);
    repeat (TB_DONE_LIMIT) @(posedge clk);

    tb_result("fsc_meas_sums",
              sum_errors == 0 && frames_checked >= TB_MIN_FRAMES && nonzero_sums > 0 &&
                  tb_rs_saturated > 0 && tb_out_saturated > 0,
              $sformatf(
              "%0d sum errors in %0d frames, %0d nonzero sums, %0d %0d saturated",
              sum_errors,
              frames_checked,
              nonzero_sums,
              tb_rs_saturated,
              tb_out_saturated
              ));
    tb_result("fsc_meas_fields", field_errors == 0 && frames_checked >= TB_MIN_FRAMES, $sformatf(
              "%0d field errors", field_errors));
    tb_result("fsc_meas_timing", timing_errors == 0 && tb_pending.size() == 0, $sformatf(
              "%0d timing errors, %0d frames unreported", timing_errors, tb_pending.size()));
    tb_result("fsc_meas_reset", reset_errors == 0, $sformatf("%0d reset errors", reset_errors));
    $display("%0d frames checked, %0d nonzero sums, %0d removed and %0d output samples saturated",
             frames_checked, nonzero_sums, tb_rs_saturated, tb_out_saturated);
    $finish;
  end

endmodule
