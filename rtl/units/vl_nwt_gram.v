// ============================================================================
// vl_nwt_gram.v : Gram matrix and gradient MAC array
// ============================================================================
module vl_nwt_gram #(
    parameter integer DPD_ORDER  = 7,
    parameter integer DPD_MEMORY = 4,
    parameter integer CAP_DEPTH  = 4096
) (
    input wire clk,
    input wire rst_n,

    // control
    input  wire        gram_start,
    input  wire [31:0] gram_ginv,
    output reg         gram_done,

    // capture read port, data one cycle later
    output wire        gram_cap_rd_en,
    output wire [13:0] gram_cap_rd_addr,
    input  wire [31:0] cap_u_rd_data,
    input  wire [31:0] cap_y_rd_data,

    // finished entries, one per cycle
    output reg        gram_wr_r_en,
    output reg        gram_wr_g_en,
    output reg [10:0] gram_wr_addr,
    output reg [95:0] gram_wr_data
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam integer NWT_IQ_W = 2 * VL_SAMPLE_W;
  localparam integer NWT_COLS = DPD_ORDER * DPD_MEMORY;
  localparam integer NWT_TRI = NWT_COLS * (NWT_COLS + 1) / 2;
  localparam integer NWT_ENTRIES = NWT_TRI + NWT_COLS;
  localparam integer NWT_PASSES = (NWT_ENTRIES + VL_NWT_MACS - 1) / VL_NWT_MACS;
  localparam integer NWT_SAMPLES = CAP_DEPTH + VL_CAP_HIST;
  localparam integer NWT_BASIS_W = DPD_ORDER * NWT_IQ_W;
  localparam integer NWT_TAPS_W = DPD_MEMORY * NWT_BASIS_W;

  localparam integer NWT_PASS_W = $clog2(NWT_PASSES + 1);
  localparam integer NWT_SEL_W = $clog2(NWT_COLS + 1);
  localparam integer NWT_SELS_W = VL_NWT_MACS * NWT_SEL_W;
  localparam integer NWT_SEL_SPAN = 1 << NWT_SEL_W;
  localparam integer NWT_SLOT_W = $clog2(VL_NWT_MACS + 1);
  localparam integer NWT_ENTRY_W = VL_NWT_TRI_AW;
  localparam integer NWT_ENTRY_DATA_W = 2 * VL_GRAM_W;
  localparam integer NWT_HOLD_W = VL_NWT_MACS * NWT_ENTRY_DATA_W;

  // ---------------------------------------------------------------------------
  // Arithmetic widths
  // ---------------------------------------------------------------------------
  localparam integer NWT_PROD_W = 2 * VL_SAMPLE_W;
  localparam integer NWT_TERM_W = NWT_PROD_W + 1;
  localparam integer NWT_HALF_W = VL_GRAM_W / 2;
  localparam integer NWT_TERM_HI_W = NWT_TERM_W - NWT_HALF_W;
  localparam integer NWT_GI_FRAC = 14;  // gi is Q2.14
  localparam integer NWT_YG_W = NWT_TERM_W - NWT_GI_FRAC;
  localparam integer NWT_DIFF_W = NWT_YG_W + 1;

  localparam [NWT_TERM_W-1:0] NWT_GI_HALF = 1 << (NWT_GI_FRAC - 1);
  localparam [VL_SAMPLE_W-1:0] NWT_SAMPLE_MAX = {1'b0, {(VL_SAMPLE_W - 1) {1'b1}}};
  localparam [VL_SAMPLE_W-1:0] NWT_SAMPLE_MIN = {1'b1, {(VL_SAMPLE_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Counter limits
  // ---------------------------------------------------------------------------
  localparam integer NWT_LAST_INDEX_INT = NWT_SAMPLES - 1;
  localparam integer NWT_LAST_PASS_INT = NWT_PASSES - 1;
  localparam integer NWT_LAST_COL_INT = NWT_COLS - 1;

  localparam [VL_CAP_AW-1:0] NWT_LAST_INDEX = NWT_LAST_INDEX_INT[VL_CAP_AW-1:0];
  localparam [VL_CAP_AW-1:0] NWT_HIST = VL_CAP_HIST[VL_CAP_AW-1:0];
  localparam [NWT_PASS_W-1:0] NWT_LAST_PASS = NWT_LAST_PASS_INT[NWT_PASS_W-1:0];
  localparam [NWT_SEL_W-1:0] NWT_LAST_COL = NWT_LAST_COL_INT[NWT_SEL_W-1:0];
  localparam [NWT_SEL_W-1:0] NWT_ERROR_COL = NWT_COLS[NWT_SEL_W-1:0];
  localparam [NWT_SLOT_W-1:0] NWT_ALL_SLOTS = VL_NWT_MACS[NWT_SLOT_W-1:0];
  localparam [NWT_SLOT_W-1:0] NWT_ONE_SLOT = 1;
  localparam [NWT_ENTRY_W-1:0] NWT_TRI_END = NWT_TRI[NWT_ENTRY_W-1:0];
  localparam [NWT_ENTRY_W-1:0] NWT_ENTRY_END = NWT_ENTRIES[NWT_ENTRY_W-1:0];

  // ---------------------------------------------------------------------------
  // Stages, counted in cycles from the read request
  // ---------------------------------------------------------------------------
  // s0 read request, s2 capture words, s38 basis terms, s39 taps and error,
  // s40 MAC operands, s41 products, s42 terms, s43 sums, s44 carries folded.
  localparam integer NWT_ERR_STAGE = 6;
  localparam integer NWT_TAP_STAGE = 2 + VL_BASIS_LAT + 1;
  localparam integer NWT_TERM_STAGE = NWT_TAP_STAGE + 3;
  localparam integer NWT_HOLD_STAGE = NWT_TERM_STAGE + 2;
  localparam integer NWT_CTL_LEN = NWT_HOLD_STAGE;
  localparam integer NWT_ERR_LEN = NWT_TAP_STAGE - NWT_ERR_STAGE;

  // ---------------------------------------------------------------------------
  // Sample flags
  // ---------------------------------------------------------------------------
  localparam integer NWT_CTL_FIRST = 0;  // k = 0, pass boundary
  localparam integer NWT_CTL_LOAD = 1;  // k = 8, first accumulated sample
  localparam integer NWT_CTL_ACC = 2;  // k >= 8, processing range
  localparam integer NWT_CTL_LAST = 3;  // last sample of the pass
  localparam integer NWT_CTL_FINAL = 4;  // last sample of the last pass
  localparam integer NWT_CTL_W = 5;

  // ---------------------------------------------------------------------------
  // Capture read sequence, passes back to back
  // ---------------------------------------------------------------------------
  reg                   nwt_rd_run;
  reg  [NWT_PASS_W-1:0] nwt_rd_pass;
  reg  [ VL_CAP_AW-1:0] nwt_rd_index;

  wire                  nwt_rd_last_s0;
  wire                  nwt_rd_final_s0;
  wire [ NWT_CTL_W-1:0] nwt_ctl_s0;

  assign nwt_rd_last_s0  = (nwt_rd_index == NWT_LAST_INDEX);
  assign nwt_rd_final_s0 = nwt_rd_last_s0 && (nwt_rd_pass == NWT_LAST_PASS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nwt_rd_run   <= 1'b0;
      nwt_rd_pass  <= {NWT_PASS_W{1'b0}};
      nwt_rd_index <= {VL_CAP_AW{1'b0}};
    end else if (gram_start) begin
      nwt_rd_run   <= 1'b1;
      nwt_rd_pass  <= {NWT_PASS_W{1'b0}};
      nwt_rd_index <= {VL_CAP_AW{1'b0}};
    end else if (nwt_rd_run) begin
      if (nwt_rd_last_s0) begin
        nwt_rd_index <= {VL_CAP_AW{1'b0}};
        nwt_rd_pass  <= nwt_rd_pass + 1'b1;
        if (nwt_rd_final_s0) begin
          nwt_rd_run <= 1'b0;
        end
      end else begin
        nwt_rd_index <= nwt_rd_index + 1'b1;
      end
    end
  end

  assign gram_cap_rd_en = nwt_rd_run;
  assign gram_cap_rd_addr = nwt_rd_index;

  assign nwt_ctl_s0[NWT_CTL_FIRST] = nwt_rd_run && (nwt_rd_index == {VL_CAP_AW{1'b0}});
  assign nwt_ctl_s0[NWT_CTL_LOAD] = nwt_rd_run && (nwt_rd_index == NWT_HIST);
  assign nwt_ctl_s0[NWT_CTL_ACC] = nwt_rd_run && (nwt_rd_index >= NWT_HIST);
  assign nwt_ctl_s0[NWT_CTL_LAST] = nwt_rd_run && nwt_rd_last_s0;
  assign nwt_ctl_s0[NWT_CTL_FINAL] = nwt_rd_run && nwt_rd_final_s0;

  // ---------------------------------------------------------------------------
  // Flag line, entry s-1 at stage s
  // ---------------------------------------------------------------------------
  reg  [NWT_CTL_LEN*NWT_CTL_W-1:0] nwt_ctl_line;

  wire                             nwt_first_s39;
  wire                             nwt_acc_s41;
  wire                             nwt_load_s42;
  wire                             nwt_last_s44;
  wire                             nwt_final_s44;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nwt_ctl_line <= {(NWT_CTL_LEN * NWT_CTL_W) {1'b0}};
    end else begin
      nwt_ctl_line <= {nwt_ctl_line[(NWT_CTL_LEN-1)*NWT_CTL_W-1:0], nwt_ctl_s0};
    end
  end

  assign nwt_first_s39 = nwt_ctl_line[(NWT_TAP_STAGE-1)*NWT_CTL_W+NWT_CTL_FIRST];
  assign nwt_acc_s41   = nwt_ctl_line[(NWT_TERM_STAGE-2)*NWT_CTL_W+NWT_CTL_ACC];
  assign nwt_load_s42  = nwt_ctl_line[(NWT_TERM_STAGE-1)*NWT_CTL_W+NWT_CTL_LOAD];
  assign nwt_last_s44  = nwt_ctl_line[(NWT_HOLD_STAGE-1)*NWT_CTL_W+NWT_CTL_LAST];
  assign nwt_final_s44 = nwt_ctl_line[(NWT_HOLD_STAGE-1)*NWT_CTL_W+NWT_CTL_FINAL];

  // ---------------------------------------------------------------------------
  // Capture words and inverse gain
  // ---------------------------------------------------------------------------
  reg [NWT_IQ_W-1:0] nwt_ginv;
  reg [NWT_IQ_W-1:0] nwt_u_s2;
  reg [NWT_IQ_W-1:0] nwt_y_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nwt_ginv <= {NWT_IQ_W{1'b0}};
    end else if (gram_start) begin
      nwt_ginv <= gram_ginv;
    end
  end

  always @(posedge clk) begin
    nwt_u_s2 <= cap_u_rd_data;
    nwt_y_s2 <= cap_y_rd_data;
  end

  // ---------------------------------------------------------------------------
  // Error e = sat16(u - yg)
  // ---------------------------------------------------------------------------
  wire signed [VL_SAMPLE_W-1:0] nwt_y_re_s2;
  wire signed [VL_SAMPLE_W-1:0] nwt_y_im_s2;
  wire signed [VL_SAMPLE_W-1:0] nwt_gi_re;
  wire signed [VL_SAMPLE_W-1:0] nwt_gi_im;

  reg signed  [ NWT_PROD_W-1:0] nwt_rr_s3;
  reg signed  [ NWT_PROD_W-1:0] nwt_ii_s3;
  reg signed  [ NWT_PROD_W-1:0] nwt_ri_s3;
  reg signed  [ NWT_PROD_W-1:0] nwt_ir_s3;
  reg signed  [ NWT_TERM_W-1:0] nwt_yg_re_s4;
  reg signed  [ NWT_TERM_W-1:0] nwt_yg_im_s4;
  reg signed  [   NWT_YG_W-1:0] nwt_yg_re_s5;
  reg signed  [   NWT_YG_W-1:0] nwt_yg_im_s5;
  reg         [   NWT_IQ_W-1:0] nwt_u_s3;
  reg         [   NWT_IQ_W-1:0] nwt_u_s4;
  reg         [   NWT_IQ_W-1:0] nwt_u_s5;
  reg         [   NWT_IQ_W-1:0] nwt_e_s6;

  wire signed [ NWT_TERM_W-1:0] nwt_yrr_wide;
  wire signed [ NWT_TERM_W-1:0] nwt_yii_wide;
  wire signed [ NWT_TERM_W-1:0] nwt_yri_wide;
  wire signed [ NWT_TERM_W-1:0] nwt_yir_wide;
  wire signed [ NWT_TERM_W-1:0] nwt_yg_re_round;
  wire signed [ NWT_TERM_W-1:0] nwt_yg_im_round;
  wire        [NWT_GI_FRAC-1:0] nwt_yg_re_frac_unused;
  wire        [NWT_GI_FRAC-1:0] nwt_yg_im_frac_unused;
  wire        [   NWT_YG_W-1:0] nwt_yg_re_value;
  wire        [   NWT_YG_W-1:0] nwt_yg_im_value;
  wire        [ NWT_DIFF_W-1:0] nwt_u_re_s5;
  wire        [ NWT_DIFF_W-1:0] nwt_u_im_s5;
  wire        [ NWT_DIFF_W-1:0] nwt_diff_re;
  wire        [ NWT_DIFF_W-1:0] nwt_diff_im;

  assign nwt_y_re_s2 = $signed(nwt_y_s2[VL_SAMPLE_W-1:0]);
  assign nwt_y_im_s2 = $signed(nwt_y_s2[NWT_IQ_W-1:VL_SAMPLE_W]);
  assign nwt_gi_re   = $signed(nwt_ginv[VL_SAMPLE_W-1:0]);
  assign nwt_gi_im   = $signed(nwt_ginv[NWT_IQ_W-1:VL_SAMPLE_W]);

  always @(posedge clk) begin
    nwt_rr_s3 <= nwt_y_re_s2 * nwt_gi_re;
    nwt_ii_s3 <= nwt_y_im_s2 * nwt_gi_im;
    nwt_ri_s3 <= nwt_y_re_s2 * nwt_gi_im;
    nwt_ir_s3 <= nwt_y_im_s2 * nwt_gi_re;
    nwt_u_s3  <= nwt_u_s2;
  end

  assign nwt_yrr_wide = {nwt_rr_s3[NWT_PROD_W-1], nwt_rr_s3};
  assign nwt_yii_wide = {nwt_ii_s3[NWT_PROD_W-1], nwt_ii_s3};
  assign nwt_yri_wide = {nwt_ri_s3[NWT_PROD_W-1], nwt_ri_s3};
  assign nwt_yir_wide = {nwt_ir_s3[NWT_PROD_W-1], nwt_ir_s3};

  always @(posedge clk) begin
    nwt_yg_re_s4 <= nwt_yrr_wide - nwt_yii_wide;
    nwt_yg_im_s4 <= nwt_yri_wide + nwt_yir_wide;
    nwt_u_s4     <= nwt_u_s3;
  end

  assign nwt_yg_re_round = nwt_yg_re_s4 + $signed(NWT_GI_HALF);
  assign nwt_yg_im_round = nwt_yg_im_s4 + $signed(NWT_GI_HALF);
  assign {nwt_yg_re_value, nwt_yg_re_frac_unused} = nwt_yg_re_round;
  assign {nwt_yg_im_value, nwt_yg_im_frac_unused} = nwt_yg_im_round;

  always @(posedge clk) begin
    nwt_yg_re_s5 <= $signed(nwt_yg_re_value);
    nwt_yg_im_s5 <= $signed(nwt_yg_im_value);
    nwt_u_s5     <= nwt_u_s4;
  end

  function [VL_SAMPLE_W-1:0] nwt_sat;
    input [NWT_DIFF_W-1:0] value;
    begin
      if (!value[NWT_DIFF_W-1] && (|value[NWT_DIFF_W-2:VL_SAMPLE_W-1])) begin
        nwt_sat = NWT_SAMPLE_MAX;
      end else if (value[NWT_DIFF_W-1] && !(&value[NWT_DIFF_W-2:VL_SAMPLE_W-1])) begin
        nwt_sat = NWT_SAMPLE_MIN;
      end else begin
        nwt_sat = value[VL_SAMPLE_W-1:0];
      end
    end
  endfunction

  assign nwt_u_re_s5 = {
    {(NWT_DIFF_W - VL_SAMPLE_W) {nwt_u_s5[VL_SAMPLE_W-1]}}, nwt_u_s5[VL_SAMPLE_W-1:0]
  };
  assign nwt_u_im_s5 = {
    {(NWT_DIFF_W - VL_SAMPLE_W) {nwt_u_s5[NWT_IQ_W-1]}}, nwt_u_s5[NWT_IQ_W-1:VL_SAMPLE_W]
  };
  assign nwt_diff_re = nwt_u_re_s5 - {nwt_yg_re_s5[NWT_YG_W-1], nwt_yg_re_s5};
  assign nwt_diff_im = nwt_u_im_s5 - {nwt_yg_im_s5[NWT_YG_W-1], nwt_yg_im_s5};

  always @(posedge clk) begin
    nwt_e_s6 <= {nwt_sat(nwt_diff_im), nwt_sat(nwt_diff_re)};
  end

  // ---------------------------------------------------------------------------
  // Error line to the tap stage
  // ---------------------------------------------------------------------------
  reg  [NWT_ERR_LEN*NWT_IQ_W-1:0] nwt_e_line;
  wire [            NWT_IQ_W-1:0] nwt_e_s39;

  always @(posedge clk) begin
    nwt_e_line <= {nwt_e_line[(NWT_ERR_LEN-1)*NWT_IQ_W-1:0], nwt_e_s6};
  end

  assign nwt_e_s39 = nwt_e_line[(NWT_ERR_LEN-1)*NWT_IQ_W+:NWT_IQ_W];

  // ---------------------------------------------------------------------------
  // Basis terms and memory taps
  // ---------------------------------------------------------------------------
  wire [NWT_BASIS_W-1:0] nwt_basis_s38;
  reg  [ NWT_TAPS_W-1:0] nwt_tap_s39;

  vl_basis #(
      .DPD_ORDER(DPD_ORDER)
  ) u_basis (
      .clk       (clk),
      .basis_in_i(nwt_u_s2[VL_SAMPLE_W-1:0]),
      .basis_in_q(nwt_u_s2[NWT_IQ_W-1:VL_SAMPLE_W]),
      .basis_out (nwt_basis_s38)
  );

  // Every pass starts with eight samples that are not accumulated, so the
  // taps hold only samples of the current pass when accumulation begins.
  generate
    if (DPD_MEMORY == 1) begin : g_tap_one
      always @(posedge clk) begin
        nwt_tap_s39 <= nwt_basis_s38;
      end
    end else begin : g_tap_line
      always @(posedge clk) begin
        nwt_tap_s39 <= {nwt_tap_s39[(DPD_MEMORY-1)*NWT_BASIS_W-1:0], nwt_basis_s38};
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Columns, p = (k-1)*M + m, error last
  // ---------------------------------------------------------------------------
  wire [NWT_SEL_SPAN*NWT_IQ_W-1:0] nwt_col_s39;

  genvar order;
  genvar mem;
  generate
    for (order = 0; order < DPD_ORDER; order = order + 1) begin : g_col_order
      for (mem = 0; mem < DPD_MEMORY; mem = mem + 1) begin : g_col_mem
        localparam integer COL = order * DPD_MEMORY + mem;
        localparam integer TAP = mem * DPD_ORDER + order;

        assign nwt_col_s39[COL*NWT_IQ_W+:NWT_IQ_W] = nwt_tap_s39[TAP*NWT_IQ_W+:NWT_IQ_W];
      end
    end
  endgenerate

  assign nwt_col_s39[NWT_COLS*NWT_IQ_W+:NWT_IQ_W] = nwt_e_s39;

  // Select codes past the error column read zero, so every mux input is
  // defined.
  generate
    if (NWT_COLS + 1 < NWT_SEL_SPAN) begin : g_col_pad
      assign nwt_col_s39[NWT_SEL_SPAN*NWT_IQ_W-1:(NWT_COLS+1)*NWT_IQ_W] = {
        ((NWT_SEL_SPAN - NWT_COLS - 1) * NWT_IQ_W) {1'b0}
      };
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Entry walker, packed upper triangle then gradient
  // ---------------------------------------------------------------------------
  // The walker fills the select shadow of the next pass, one entry per cycle,
  // while the current pass runs. Entries past the end select column 0 and are
  // never written back.
  reg  [ NWT_SEL_W-1:0] nwt_walk_p;
  reg  [ NWT_SEL_W-1:0] nwt_walk_q;
  reg                   nwt_walk_grad;
  reg                   nwt_walk_end;
  reg  [NWT_SLOT_W-1:0] nwt_walk_left;
  reg  [NWT_SELS_W-1:0] nwt_shadow_a;
  reg  [NWT_SELS_W-1:0] nwt_shadow_b;
  reg  [NWT_SELS_W-1:0] nwt_sel_a;
  reg  [NWT_SELS_W-1:0] nwt_sel_b;

  wire                  nwt_walk_step;
  wire                  nwt_walk_row_end;
  wire [ NWT_SEL_W-1:0] nwt_walk_a;
  wire [ NWT_SEL_W-1:0] nwt_walk_b;

  assign nwt_walk_step = (nwt_walk_left != {NWT_SLOT_W{1'b0}});
  assign nwt_walk_row_end = (nwt_walk_q == NWT_LAST_COL);
  assign nwt_walk_a = nwt_walk_end ? {NWT_SEL_W{1'b0}} : nwt_walk_p;
  assign nwt_walk_b = nwt_walk_end ? {NWT_SEL_W{1'b0}} : nwt_walk_grad ? NWT_ERROR_COL : nwt_walk_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nwt_walk_p    <= {NWT_SEL_W{1'b0}};
      nwt_walk_q    <= {NWT_SEL_W{1'b0}};
      nwt_walk_grad <= 1'b0;
      nwt_walk_end  <= 1'b0;
      nwt_walk_left <= {NWT_SLOT_W{1'b0}};
    end else if (gram_start) begin
      nwt_walk_p    <= {NWT_SEL_W{1'b0}};
      nwt_walk_q    <= {NWT_SEL_W{1'b0}};
      nwt_walk_grad <= 1'b0;
      nwt_walk_end  <= 1'b0;
      nwt_walk_left <= NWT_ALL_SLOTS;
    end else if (nwt_walk_step) begin
      nwt_walk_left <= nwt_walk_left - 1'b1;
      if (nwt_walk_grad) begin
        if (nwt_walk_p == NWT_LAST_COL) begin
          nwt_walk_end <= 1'b1;
        end else begin
          nwt_walk_p <= nwt_walk_p + 1'b1;
        end
      end else if (nwt_walk_row_end) begin
        if (nwt_walk_p == NWT_LAST_COL) begin
          nwt_walk_grad <= 1'b1;
          nwt_walk_p    <= {NWT_SEL_W{1'b0}};
        end else begin
          nwt_walk_p <= nwt_walk_p + 1'b1;
          nwt_walk_q <= nwt_walk_p + 1'b1;
        end
      end else begin
        nwt_walk_q <= nwt_walk_q + 1'b1;
      end
    end else if (nwt_first_s39) begin
      nwt_walk_left <= NWT_ALL_SLOTS;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nwt_shadow_a <= {NWT_SELS_W{1'b0}};
      nwt_shadow_b <= {NWT_SELS_W{1'b0}};
      nwt_sel_a    <= {NWT_SELS_W{1'b0}};
      nwt_sel_b    <= {NWT_SELS_W{1'b0}};
    end else begin
      if (nwt_walk_step) begin
        nwt_shadow_a <= {nwt_walk_a, nwt_shadow_a[NWT_SELS_W-1:NWT_SEL_W]};
        nwt_shadow_b <= {nwt_walk_b, nwt_shadow_b[NWT_SELS_W-1:NWT_SEL_W]};
      end
      if (nwt_first_s39) begin
        nwt_sel_a <= nwt_shadow_a;
        nwt_sel_b <= nwt_shadow_b;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MAC array, conj(a) * b per slot
  // ---------------------------------------------------------------------------
  wire [NWT_HOLD_W-1:0] nwt_sums;

  genvar slot;
  genvar part;
  generate
    for (slot = 0; slot < VL_NWT_MACS; slot = slot + 1) begin : g_mac
      wire        [  NWT_SEL_W-1:0] nwt_mac_sel_a;
      wire        [  NWT_SEL_W-1:0] nwt_mac_sel_b;

      reg         [   NWT_IQ_W-1:0] nwt_a_s40;
      reg         [   NWT_IQ_W-1:0] nwt_b_s40;
      reg signed  [ NWT_PROD_W-1:0] nwt_rr_s41;
      reg signed  [ NWT_PROD_W-1:0] nwt_ii_s41;
      reg signed  [ NWT_PROD_W-1:0] nwt_ri_s41;
      reg signed  [ NWT_PROD_W-1:0] nwt_ir_s41;
      reg         [ NWT_TERM_W-1:0] nwt_term_re_s42;
      reg         [ NWT_TERM_W-1:0] nwt_term_im_s42;

      wire signed [VL_SAMPLE_W-1:0] nwt_a_re;
      wire signed [VL_SAMPLE_W-1:0] nwt_a_im;
      wire signed [VL_SAMPLE_W-1:0] nwt_b_re;
      wire signed [VL_SAMPLE_W-1:0] nwt_b_im;
      wire        [ NWT_TERM_W-1:0] nwt_rr_wide;
      wire        [ NWT_TERM_W-1:0] nwt_ii_wide;
      wire        [ NWT_TERM_W-1:0] nwt_ri_wide;
      wire        [ NWT_TERM_W-1:0] nwt_ir_wide;

      assign nwt_mac_sel_a = nwt_sel_a[slot*NWT_SEL_W+:NWT_SEL_W];
      assign nwt_mac_sel_b = nwt_sel_b[slot*NWT_SEL_W+:NWT_SEL_W];

      always @(posedge clk) begin
        nwt_a_s40 <= nwt_col_s39[nwt_mac_sel_a*NWT_IQ_W+:NWT_IQ_W];
        nwt_b_s40 <= nwt_col_s39[nwt_mac_sel_b*NWT_IQ_W+:NWT_IQ_W];
      end

      assign nwt_a_re = $signed(nwt_a_s40[VL_SAMPLE_W-1:0]);
      assign nwt_a_im = $signed(nwt_a_s40[NWT_IQ_W-1:VL_SAMPLE_W]);
      assign nwt_b_re = $signed(nwt_b_s40[VL_SAMPLE_W-1:0]);
      assign nwt_b_im = $signed(nwt_b_s40[NWT_IQ_W-1:VL_SAMPLE_W]);

      always @(posedge clk) begin
        nwt_rr_s41 <= nwt_a_re * nwt_b_re;
        nwt_ii_s41 <= nwt_a_im * nwt_b_im;
        nwt_ri_s41 <= nwt_a_re * nwt_b_im;
        nwt_ir_s41 <= nwt_a_im * nwt_b_re;
      end

      assign nwt_rr_wide = {nwt_rr_s41[NWT_PROD_W-1], nwt_rr_s41};
      assign nwt_ii_wide = {nwt_ii_s41[NWT_PROD_W-1], nwt_ii_s41};
      assign nwt_ri_wide = {nwt_ri_s41[NWT_PROD_W-1], nwt_ri_s41};
      assign nwt_ir_wide = {nwt_ir_s41[NWT_PROD_W-1], nwt_ir_s41};

      // A term outside the accumulated range is zero, so the sums below take
      // only the load flag, and after their adders.
      always @(posedge clk) begin
        if (nwt_acc_s41) begin
          nwt_term_re_s42 <= nwt_rr_wide + nwt_ii_wide;
          nwt_term_im_s42 <= nwt_ri_wide - nwt_ir_wide;
        end else begin
          nwt_term_re_s42 <= {NWT_TERM_W{1'b0}};
          nwt_term_im_s42 <= {NWT_TERM_W{1'b0}};
        end
      end

      // Each 48-bit sum is kept as two 24-bit halves. The low half's carry
      // enters the high half one cycle later, and the idle cycle after the
      // last sample of a pass folds the final carry in.
      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire [NWT_TERM_W-1:0] nwt_term_s42;
        wire [NWT_HALF_W-1:0] nwt_term_lo;
        wire [NWT_HALF_W-1:0] nwt_term_hi;
        reg  [NWT_HALF_W-1:0] nwt_sum_lo;
        reg  [NWT_HALF_W-1:0] nwt_sum_hi;
        reg                   nwt_sum_carry;

        assign nwt_term_s42 = (part == 0) ? nwt_term_re_s42 : nwt_term_im_s42;
        assign nwt_term_lo = nwt_term_s42[NWT_HALF_W-1:0];
        assign nwt_term_hi = {
          {(NWT_HALF_W - NWT_TERM_HI_W) {nwt_term_s42[NWT_TERM_W-1]}},
          nwt_term_s42[NWT_TERM_W-1:NWT_HALF_W]
        };

        always @(posedge clk) begin
          if (nwt_load_s42) begin
            nwt_sum_hi <= nwt_term_hi;
            {nwt_sum_carry, nwt_sum_lo} <= {1'b0, nwt_term_lo};
          end else begin
            nwt_sum_hi <= nwt_sum_hi + nwt_term_hi + {{(NWT_HALF_W - 1) {1'b0}}, nwt_sum_carry};
            {nwt_sum_carry, nwt_sum_lo} <= {1'b0, nwt_sum_lo} + {1'b0, nwt_term_lo};
          end
        end

        assign nwt_sums[slot*NWT_ENTRY_DATA_W+part*VL_GRAM_W+:VL_GRAM_W] = {nwt_sum_hi, nwt_sum_lo};
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Write-back, slot 0 first
  // ---------------------------------------------------------------------------
  reg  [ NWT_HOLD_W-1:0] nwt_hold;
  reg  [ NWT_SLOT_W-1:0] nwt_wb_left;
  reg  [NWT_ENTRY_W-1:0] nwt_wb_entry;
  reg                    nwt_wb_final;

  wire                   nwt_wb_step;
  wire                   nwt_wb_live;
  wire                   nwt_wb_tri;
  wire [NWT_ENTRY_W-1:0] nwt_wb_grad_entry;

  assign nwt_wb_step = (nwt_wb_left != {NWT_SLOT_W{1'b0}});
  assign nwt_wb_live = nwt_wb_step && (nwt_wb_entry < NWT_ENTRY_END);
  assign nwt_wb_tri = (nwt_wb_entry < NWT_TRI_END);
  assign nwt_wb_grad_entry = nwt_wb_entry - NWT_TRI_END;

  always @(posedge clk) begin
    if (nwt_last_s44) begin
      nwt_hold <= nwt_sums;
    end else if (nwt_wb_step) begin
      nwt_hold <= {{NWT_ENTRY_DATA_W{1'b0}}, nwt_hold[NWT_HOLD_W-1:NWT_ENTRY_DATA_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nwt_wb_left  <= {NWT_SLOT_W{1'b0}};
      nwt_wb_entry <= {NWT_ENTRY_W{1'b0}};
      nwt_wb_final <= 1'b0;
      gram_done    <= 1'b0;
    end else begin
      gram_done <= nwt_wb_final && (nwt_wb_left == NWT_ONE_SLOT);
      if (gram_start) begin
        nwt_wb_left  <= {NWT_SLOT_W{1'b0}};
        nwt_wb_entry <= {NWT_ENTRY_W{1'b0}};
        nwt_wb_final <= 1'b0;
      end else if (nwt_last_s44) begin
        nwt_wb_left  <= NWT_ALL_SLOTS;
        nwt_wb_final <= nwt_final_s44;
      end else if (nwt_wb_step) begin
        nwt_wb_left <= nwt_wb_left - 1'b1;
        if (nwt_wb_live) begin
          nwt_wb_entry <= nwt_wb_entry + 1'b1;
        end
        if (nwt_wb_left == NWT_ONE_SLOT) begin
          nwt_wb_final <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_wr_r_en <= 1'b0;
      gram_wr_g_en <= 1'b0;
      gram_wr_addr <= {VL_NWT_TRI_AW{1'b0}};
    end else begin
      gram_wr_r_en <= nwt_wb_live && nwt_wb_tri;
      gram_wr_g_en <= nwt_wb_live && !nwt_wb_tri;
      if (nwt_wb_tri) begin
        gram_wr_addr <= nwt_wb_entry;
      end else begin
        gram_wr_addr <= nwt_wb_grad_entry;
      end
    end
  end

  always @(posedge clk) begin
    gram_wr_data <= nwt_hold[NWT_ENTRY_DATA_W-1:0];
  end

endmodule
