// ============================================================================
// vl_cap_farrow_tb.sv : unit testbench of the interpolation pass
// ============================================================================

`include "vl_tb_build.svh"

module vl_cap_farrow_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int CAP_DEPTH = `TB_CAP_DEPTH;

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Timing and sizes
  // ---------------------------------------------------------------------------
  localparam int TB_WORDS = CAP_DEPTH + VL_CAP_HIST;
  localparam int TB_MEM_WORDS = 1 << VL_CAP_AW;
  localparam int TB_TAPS = 4;
  localparam int TB_PASS_LIMIT = TB_WORDS + 64;
  localparam int TB_F_FIRST_MAX = 200;

  // y = 4 * sum(h * f) with h in Q2.14, so a unit of y is 2^12 of the sum
  localparam longint TB_Y_UNIT = 4096;
  localparam longint TB_Y_HALF = 2048;

  // Fit sum names
  localparam int TB_NUM_SUMS = 15;
  localparam string TB_SUM_NAME[TB_NUM_SUMS] = '{
      "P",
      "D",
      "Q",
      "a.re",
      "a.im",
      "b.re",
      "b.im",
      "c.re",
      "c.im",
      "Ag.re",
      "Ag.im",
      "v2.re",
      "v2.im",
      "v3.re",
      "v3.im"
  };

  // ---------------------------------------------------------------------------
  // Clock and unit under test
  // ---------------------------------------------------------------------------
  `include "vl_unit_tb.svh"

  logic rst_n;

  logic        farrow_start;
  logic [13:0] farrow_f_first;
  logic [63:0] farrow_taps;
  logic        farrow_u_rd_en;
  logic [13:0] farrow_u_rd_addr;
  logic [31:0] farrow_u_data;
  logic        farrow_f_rd_en;
  logic [13:0] farrow_f_rd_addr;
  logic [27:0] farrow_f_data;
  logic        farrow_y_wr_en;
  logic [13:0] farrow_y_wr_addr;
  logic [31:0] farrow_y_wr_data;
  logic        farrow_done;
  logic [47:0] farrow_ag_re;
  logic [47:0] farrow_ag_im;
  logic [47:0] farrow_bg;
  logic [47:0] farrow_dd;
  logic [47:0] farrow_gg;
  logic [47:0] farrow_ud_re;
  logic [47:0] farrow_ud_im;
  logic [47:0] farrow_ug_re;
  logic [47:0] farrow_ug_im;
  logic [47:0] farrow_dg_re;
  logic [47:0] farrow_dg_im;
  logic [47:0] farrow_dy_re;
  logic [47:0] farrow_dy_im;
  logic [47:0] farrow_gy_re;
  logic [47:0] farrow_gy_im;

  vl_cap_farrow #(
      .CAP_DEPTH(CAP_DEPTH)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .farrow_start    (farrow_start),
      .farrow_f_first  (farrow_f_first),
      .farrow_taps     (farrow_taps),
      .farrow_u_rd_en  (farrow_u_rd_en),
      .farrow_u_rd_addr(farrow_u_rd_addr),
      .farrow_u_data   (farrow_u_data),
      .farrow_f_rd_en  (farrow_f_rd_en),
      .farrow_f_rd_addr(farrow_f_rd_addr),
      .farrow_f_data   (farrow_f_data),
      .farrow_y_wr_en  (farrow_y_wr_en),
      .farrow_y_wr_addr(farrow_y_wr_addr),
      .farrow_y_wr_data(farrow_y_wr_data),
      .farrow_done     (farrow_done),
      .farrow_ag_re    (farrow_ag_re),
      .farrow_ag_im    (farrow_ag_im),
      .farrow_bg       (farrow_bg),
      .farrow_dd       (farrow_dd),
      .farrow_gg       (farrow_gg),
      .farrow_ud_re    (farrow_ud_re),
      .farrow_ud_im    (farrow_ud_im),
      .farrow_ug_re    (farrow_ug_re),
      .farrow_ug_im    (farrow_ug_im),
      .farrow_dg_re    (farrow_dg_re),
      .farrow_dg_im    (farrow_dg_im),
      .farrow_dy_re    (farrow_dy_re),
      .farrow_dy_im    (farrow_dy_im),
      .farrow_gy_re    (farrow_gy_re),
      .farrow_gy_im    (farrow_gy_im)
  );

  // ---------------------------------------------------------------------------
  // Capture memories, read data one cycle later
  // ---------------------------------------------------------------------------
  int tb_u_re         [TB_MEM_WORDS];
  int tb_u_im         [TB_MEM_WORDS];
  int tb_f_re         [TB_MEM_WORDS];
  int tb_f_im         [TB_MEM_WORDS];
  int tb_tap          [     TB_TAPS];
  int tb_f_first;

  int read_errors = 0;

  always @(posedge clk) begin
    if (farrow_u_rd_en === 1'b1) begin
      if ($isunknown(farrow_u_rd_addr) || int'(farrow_u_rd_addr) >= TB_WORDS) begin
        read_errors++;
        $error("u read at %0d, past the %0d captured words", farrow_u_rd_addr, TB_WORDS);
      end
      farrow_u_data <= {16'(tb_u_im[farrow_u_rd_addr]), 16'(tb_u_re[farrow_u_rd_addr])};
    end else if (farrow_u_rd_en !== 1'b0) begin
      read_errors++;
      $error("u read enable unknown");
    end
    if (farrow_f_rd_en === 1'b1) begin
      if ($isunknown(farrow_f_rd_addr)) begin
        read_errors++;
        $error("f read at an unknown address");
      end
      farrow_f_data <= {14'(tb_f_im[farrow_f_rd_addr]), 14'(tb_f_re[farrow_f_rd_addr])};
    end else if (farrow_f_rd_en !== 1'b0) begin
      read_errors++;
      $error("f read enable unknown");
    end
  end

  // ---------------------------------------------------------------------------
  // Reference pass
  // ---------------------------------------------------------------------------
  int     exp_y_re        [   TB_WORDS];
  int     exp_y_im        [   TB_WORDS];
  longint exp_sum         [TB_NUM_SUMS];

  int     y_saturated = 0;
  int     p_clamped = 0;
  int     ties_moved = 0;

  function automatic int tb_sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  function automatic longint tb_interp_sum(int n, bit imag);
    longint sum = 0;
    for (int k = 0; k < TB_TAPS; k++) begin
      sum += longint'(tb_tap[k]) * (imag ? tb_f_im[tb_f_first+n+k] : tb_f_re[tb_f_first+n+k]);
    end
    return sum;
  endfunction

  // A stimulus sample that would give an exact half is moved by one code,
  // so the sums do not depend on how halves are rounded.
  function automatic void tb_remove_ties();
    int moved;
    int tap_k = -1;
    for (int k = TB_TAPS - 1; k >= 0; k--) if ((tb_tap[k] % TB_Y_UNIT) != 0 && tap_k < 0) tap_k = k;
    if (tap_k < 0) return;
    do begin
      moved = 0;
      for (int n = 0; n < TB_WORDS; n++) begin
        for (int part = 0; part < 2; part++) begin
          longint sum = tb_interp_sum(n, part == 1);
          if (((sum % TB_Y_UNIT) + TB_Y_UNIT) % TB_Y_UNIT == TB_Y_HALF) begin
            int index = tb_f_first + n + tap_k;
            if (part == 0) tb_f_re[index] = (tb_f_re[index] < 8191) ? tb_f_re[index] + 1 : 8190;
            else tb_f_im[index] = (tb_f_im[index] < 8191) ? tb_f_im[index] + 1 : 8190;
            moved++;
          end
        end
      end
      ties_moved += moved;
    end while (moved != 0);
  endfunction

  function automatic int tb_interp(int n, bit imag);
    longint sum = tb_interp_sum(n, imag);
    longint rounded = (sum + TB_Y_HALF) >>> 12;
    if (rounded != longint'(tb_sat16(rounded))) y_saturated++;
    return tb_sat16(rounded);
  endfunction

  // Fit sums over n = 8 .. CAP_DEPTH+7, as exact integers
  function automatic void tb_reference();
    longint du_re[TB_WORDS];
    longint du_im[TB_WORDS];
    longint g_re [TB_WORDS];
    longint g_im [TB_WORDS];

    for (int n = 0; n < TB_WORDS; n++) begin
      longint power = longint'(tb_u_re[n]) * tb_u_re[n] + longint'(tb_u_im[n]) * tb_u_im[n];
      longint p = power >> 14;
      if (p > 32767) begin
        p = 32767;
        p_clamped++;
      end
      exp_y_re[n] = tb_interp(n, 1'b0);
      exp_y_im[n] = tb_interp(n, 1'b1);
      g_re[n] = (p * tb_u_re[n]) >>> 15;
      g_im[n] = (p * tb_u_im[n]) >>> 15;
      if (n == TB_WORDS - 1 || n == 0) begin
        du_re[n] = 0;
        du_im[n] = 0;
      end else begin
        du_re[n] = longint'(tb_u_re[n+1] - tb_u_re[n-1]) >>> 1;
        du_im[n] = longint'(tb_u_im[n+1] - tb_u_im[n-1]) >>> 1;
      end
    end

    foreach (exp_sum[i]) exp_sum[i] = 0;
    for (int n = VL_CAP_HIST; n < TB_WORDS; n++) begin
      longint ur = tb_u_re[n], ui = tb_u_im[n];
      longint yr = exp_y_re[n], yi = exp_y_im[n];
      exp_sum[0] += ur * ur + ui * ui;
      exp_sum[1] += du_re[n] * du_re[n] + du_im[n] * du_im[n];
      exp_sum[2] += g_re[n] * g_re[n] + g_im[n] * g_im[n];
      exp_sum[3] += ur * du_re[n] + ui * du_im[n];
      exp_sum[4] += ur * du_im[n] - ui * du_re[n];
      exp_sum[5] += ur * g_re[n] + ui * g_im[n];
      exp_sum[6] += ur * g_im[n] - ui * g_re[n];
      exp_sum[7] += du_re[n] * g_re[n] + du_im[n] * g_im[n];
      exp_sum[8] += du_re[n] * g_im[n] - du_im[n] * g_re[n];
      exp_sum[9] += ur * yr + ui * yi;
      exp_sum[10] += ur * yi - ui * yr;
      exp_sum[11] += du_re[n] * yr + du_im[n] * yi;
      exp_sum[12] += du_re[n] * yi - du_im[n] * yr;
      exp_sum[13] += g_re[n] * yr + g_im[n] * yi;
      exp_sum[14] += g_re[n] * yi - g_im[n] * yr;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  typedef enum {
    TB_FULL,
    TB_EXTREME,
    TB_LAGRANGE
  } tb_kind_t;

  function automatic int tb_rand(int low, int high);
    return $urandom_range(high - low, 0) + low;
  endfunction

  // Full-scale codes, zero and codes next to zero, or any code
  function automatic int tb_edge(int bits);
    int top = (1 << (bits - 1)) - 1;
    case ($urandom_range(
        5, 0
    ))
      0: return -top - 1;
      1: return top;
      2: return 0;
      3: return -1;
      4: return 1;
      default: return tb_rand(-top - 1, top);
    endcase
  endfunction

  function automatic int tb_q14(real value);
    return int'($floor(value * 16384.0 + 0.5));
  endfunction

  task automatic tb_prepare(tb_kind_t kind);
    real mu = real'($urandom_range(255, 0)) / 256.0;
    real phase = 0.0;
    real step = 0.002 + real'($urandom_range(1000, 0)) * 0.0001;
    int  amplitude = tb_rand(1000, 20000);

    tb_f_first = tb_rand(0, TB_F_FIRST_MAX);
    case (kind)
      TB_FULL: begin
        foreach (tb_tap[k]) tb_tap[k] = tb_rand(-32768, 32767);
      end
      TB_EXTREME: begin
        foreach (tb_tap[k]) tb_tap[k] = tb_edge(VL_PULSE_W);
      end
      default: begin
        tb_tap[0] = tb_q14(-mu * (mu - 1.0) * (mu - 2.0) / 6.0);
        tb_tap[1] = tb_q14((mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0);
        tb_tap[2] = tb_q14(-(mu + 1.0) * mu * (mu - 2.0) / 2.0);
        tb_tap[3] = tb_q14((mu + 1.0) * mu * (mu - 1.0) / 6.0);
      end
    endcase

    for (int i = 0; i < TB_MEM_WORDS; i++) begin
      case (kind)
        TB_FULL: begin
          tb_u_re[i] = tb_rand(-32768, 32767);
          tb_u_im[i] = tb_rand(-32768, 32767);
          tb_f_re[i] = tb_rand(-8192, 8191);
          tb_f_im[i] = tb_rand(-8192, 8191);
        end
        TB_EXTREME: begin
          tb_u_re[i] = tb_edge(VL_SAMPLE_W);
          tb_u_im[i] = tb_edge(VL_SAMPLE_W);
          tb_f_re[i] = tb_edge(VL_ADC_W);
          tb_f_im[i] = tb_edge(VL_ADC_W);
        end
        default: begin
          tb_u_re[i] = $rtoi(amplitude * $cos(phase)) + tb_rand(-64, 64);
          tb_u_im[i] = $rtoi(amplitude * $sin(phase)) + tb_rand(-64, 64);
          tb_f_re[i] = tb_u_re[i] / 4 + tb_rand(-8, 8);
          tb_f_im[i] = tb_u_im[i] / 4 + tb_rand(-8, 8);
          phase += step;
        end
      endcase
    end

    tb_remove_ties();
    tb_reference();
    farrow_f_first <= 14'(tb_f_first);
    for (int k = 0; k < TB_TAPS; k++) farrow_taps[16*k+:16] <= 16'(tb_tap[k]);
  endtask

  // ---------------------------------------------------------------------------
  // Checks of every y write and of the sums at farrow_done
  // ---------------------------------------------------------------------------
  bit tb_active = 1'b0;
  int tb_next_y = 0;
  int passes_checked = 0;
  int y_errors = 0;
  int sum_errors = 0;
  int order_errors = 0;
  int nonzero_sums = 0;

  function automatic void tb_check_sums();
    logic [47:0] seen[TB_NUM_SUMS];
    seen = '{
        farrow_bg,
        farrow_dd,
        farrow_gg,
        farrow_ud_re,
        farrow_ud_im,
        farrow_ug_re,
        farrow_ug_im,
        farrow_dg_re,
        farrow_dg_im,
        farrow_ag_re,
        farrow_ag_im,
        farrow_dy_re,
        farrow_dy_im,
        farrow_gy_re,
        farrow_gy_im
    };
    for (int i = 0; i < TB_NUM_SUMS; i++) begin
      if (exp_sum[i] != 0) nonzero_sums++;
      if (seen[i] !== exp_sum[i][47:0]) begin
        sum_errors++;
        $error("pass %0d: sum %s is %0d, expected %0d", passes_checked, TB_SUM_NAME[i],
               $signed(seen[i]), exp_sum[i]);
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      tb_active <= 1'b0;
    end else begin
      if (farrow_y_wr_en === 1'b1) begin
        if (!tb_active || tb_next_y >= TB_WORDS) begin
          order_errors++;
          $error("y write at %0d outside a pass", farrow_y_wr_addr);
        end else if (farrow_y_wr_addr !== 14'(tb_next_y)) begin
          order_errors++;
          $error("y write at %0d, expected %0d", farrow_y_wr_addr, tb_next_y);
        end else if (farrow_y_wr_data !== {16'(exp_y_im[tb_next_y]), 16'(exp_y_re[tb_next_y])}) begin
          y_errors++;
          if (y_errors <= 10)
            $error(
                "pass %0d: y[%0d] is (%0d, %0d), expected (%0d, %0d)",
                passes_checked,
                tb_next_y,
                $signed(
                    farrow_y_wr_data[15:0]
                ),
                $signed(
                    farrow_y_wr_data[31:16]
                ),
                exp_y_re[tb_next_y],
                exp_y_im[tb_next_y]
            );
        end
        tb_next_y++;
      end else if (farrow_y_wr_en !== 1'b0) begin
        order_errors++;
        $error("y write enable unknown");
      end

      if (farrow_done === 1'b1) begin
        if (!tb_active) begin
          order_errors++;
          $error("farrow_done outside a pass");
        end else begin
          if (tb_next_y != TB_WORDS) begin
            order_errors++;
            $error("pass %0d wrote %0d y words, expected %0d", passes_checked, tb_next_y, TB_WORDS);
          end
          tb_check_sums();
          passes_checked++;
        end
        tb_active <= 1'b0;
      end else if (farrow_done !== 1'b0) begin
        order_errors++;
        $error("farrow_done unknown");
      end

      // A start in the cycle of farrow_done opens the next pass.
      if (farrow_start === 1'b1) begin
        tb_active <= 1'b1;
        tb_next_y = 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  int timeouts = 0;

  // Returns in the middle of the cycle of farrow_done, ahead of its checks.
  task automatic tb_wait_done();
    int cycles = 0;
    @(negedge clk);
    while (farrow_done !== 1'b1 && cycles < TB_PASS_LIMIT) begin
      @(negedge clk);
      cycles++;
    end
    if (farrow_done !== 1'b1) begin
      timeouts++;
      $error("no farrow_done within %0d cycles of the start", TB_PASS_LIMIT);
    end
  endtask

  task automatic tb_start();
    farrow_start <= 1'b1;
    @(posedge clk);
    farrow_start <= 1'b0;
  endtask

  // The next stimulus is written after the edge that checks the pass before.
  task automatic tb_pass(tb_kind_t kind);
    @(negedge clk);
    tb_prepare(kind);
    repeat (4) @(posedge clk);
    tb_start();
    tb_wait_done();
  endtask

  task automatic tb_reset(int cycles);
    rst_n <= 1'b0;
    farrow_start <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  initial begin
    rst_n = 1'b0;
    farrow_start = 1'b0;
    farrow_f_first = '0;
    farrow_taps = '0;
    tb_reset(5);

    // Full-range stimulus, extremes and interpolation taps
    tb_pass(TB_FULL);
    tb_pass(TB_EXTREME);
    tb_pass(TB_LAGRANGE);

    // The same pass again, started in the cycle of farrow_done, in which the
    // sums of the pass before must still hold
    tb_start();
    tb_wait_done();

    // Reset in the middle of a pass, then a whole pass
    @(negedge clk);
    tb_prepare(TB_FULL);
    repeat (4) @(posedge clk);
    tb_start();
    repeat (TB_WORDS / 2) @(posedge clk);
    tb_reset(3);
    tb_pass(TB_LAGRANGE);
    repeat (20) @(posedge clk);

    tb_result("cap_farrow_y",
              y_errors == 0 && order_errors == 0 && read_errors == 0 &&
                  timeouts == 0 && passes_checked == 5 && y_saturated > 0,
              $sformatf(
              "%0d y errors, %0d order errors, %0d read errors, %0d time-outs, %0d passes, %0d saturated",
              y_errors,
              order_errors,
              read_errors,
              timeouts,
              passes_checked,
              y_saturated
              ));
    tb_result("cap_farrow_sums",
              sum_errors == 0 && passes_checked == 5 && p_clamped > 0 &&
                  nonzero_sums == TB_NUM_SUMS * passes_checked,
              $sformatf(
              "%0d sum errors, %0d passes, %0d nonzero sums, %0d p clamped",
              sum_errors,
              passes_checked,
              nonzero_sums,
              p_clamped
              ));
    $display("%0d passes checked, %0d y saturated, %0d p clamped, %0d tie samples moved",
             passes_checked, y_saturated, p_clamped, ties_moved);
    $finish;
  end

endmodule
