// ============================================================================
// vl_act.v : Volterra actuator, coefficient banks and limiter
// ============================================================================
module vl_act #(
    parameter integer DPD_ORDER  = 7,
    parameter integer DPD_MEMORY = 4
) (
    input wire clk,
    input wire rst_n,

    // actuator input slot
    input wire        u_valid,
    input wire [15:0] u_i,
    input wire [15:0] u_q,

    // control
    input wire        seq_coef_bank,
    input wire        reg_dpd_bypass,
    input wire        reg_lim_en,
    input wire [15:0] reg_lim_level,

    // coefficient write and read
    input  wire        coef_wr_en,
    input  wire        coef_wr_bank,
    input  wire [ 6:0] coef_wr_index,
    input  wire [31:0] coef_wr_data,
    input  wire        coef_rd_bank,
    input  wire [ 6:0] coef_rd_index,
    output reg  [31:0] act_coef_rd_data,
    input  wire        nwt_coef_rd_bank,
    input  wire [ 6:0] nwt_coef_rd_index,
    output reg  [31:0] act_nwt_rd_data,

    // output slot, VL_ACT_LAT after the input
    output reg        act_y_valid,
    output reg [15:0] act_y_i,
    output reg [15:0] act_y_q,
    output reg        act_lim_clip
);

  `include "vl_defs.vh"
  `include "vl_regmap.vh"

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam integer ACT_IQ_W = 2 * VL_SAMPLE_W;
  localparam integer ACT_TERMS = DPD_ORDER * DPD_MEMORY;
  localparam integer ACT_BASIS_W = DPD_ORDER * ACT_IQ_W;
  localparam integer ACT_BANK_W = ACT_TERMS * ACT_IQ_W;
  localparam integer ACT_PROD_W = VL_COEF_W + VL_SAMPLE_W;
  localparam integer ACT_SHIFT_1 = VL_COEF_F1 - VL_ACC_GUARD;  // 11
  localparam integer ACT_SHIFT_K = VL_COEF_FK - VL_ACC_GUARD;  // 9
  localparam integer ACT_PART_W = ACT_PROD_W - ACT_SHIFT_K;  // 23
  localparam integer ACT_TERM_W = ACT_PART_W + 1;  // 24
  localparam integer ACT_TREE_LEVELS = $clog2(VL_MAX_ORDER * VL_MAX_MEMORY + 1);
  localparam integer ACT_LEAVES = 1 << ACT_TREE_LEVELS;
  localparam integer ACT_SUM_W = ACT_TERM_W + ACT_TREE_LEVELS;  // 30
  localparam integer ACT_FILL_W = $clog2(VL_BASIS_LAT + 1);

  localparam [ACT_SUM_W-1:0] ACT_ROUND = 1 << (VL_ACC_GUARD - 1);
  localparam [ACT_IQ_W-1:0] ACT_COEF_ONE = 1 << VL_COEF_F1;
  localparam [ACT_FILL_W-1:0] ACT_FILL_DONE = VL_BASIS_LAT[ACT_FILL_W-1:0];
  localparam [VL_SAMPLE_W-1:0] ACT_SAMPLE_MAX = {1'b0, {(VL_SAMPLE_W - 1) {1'b1}}};
  localparam [VL_SAMPLE_W-1:0] ACT_SAMPLE_MIN = {1'b1, {(VL_SAMPLE_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Stages, counted in cycles from the slot at the u inputs
  // ---------------------------------------------------------------------------
  // Mode and bank are sampled at s18. In the top level a CTRL or LIM_CFG
  // write that completes at edge c then switches at slot c - 417 and a swap
  // at slot c - 416, inside the allowed range of c - 420 to c + 20.
  // Sampling next to the products would switch before c - 420.
  localparam integer ACT_SAMPLE_STAGE = 18;
  localparam integer ACT_TAP_STAGE = VL_BASIS_LAT;  // 36, with the coefficient set
  localparam integer ACT_PROD_STAGE = ACT_TAP_STAGE + 1;  // 37
  localparam integer ACT_TERM_STAGE = ACT_PROD_STAGE + 1;  // 38
  localparam integer ACT_SUM_STAGE = ACT_TERM_STAGE + ACT_TREE_LEVELS - 1;  // 43
  localparam integer ACT_LIM_IN_STAGE = ACT_SUM_STAGE + 1;  // 44
  localparam integer ACT_LIM_LAT = 2 * VL_CORDIC_LAT + 1;
  localparam integer ACT_LIM_OUT_STAGE = ACT_LIM_IN_STAGE + ACT_LIM_LAT;  // 79

  // ---------------------------------------------------------------------------
  // Line lengths
  // ---------------------------------------------------------------------------
  localparam integer ACT_VALID_LEN = VL_ACT_LAT - 1;
  localparam integer ACT_BANK_LEN = ACT_TAP_STAGE - 1 - ACT_SAMPLE_STAGE;
  localparam integer ACT_BYPASS_LEN = ACT_SUM_STAGE - ACT_SAMPLE_STAGE + 1;
  localparam integer ACT_LIM_LEN = ACT_LIM_IN_STAGE - ACT_SAMPLE_STAGE + 1;
  localparam integer ACT_U_LEN = ACT_SUM_STAGE - ACT_TAP_STAGE;
  localparam integer ACT_PAD_LEN = VL_ACT_LAT - 1 - ACT_LIM_OUT_STAGE;
  localparam integer ACT_WR_DELAY = ACT_TAP_STAGE - ACT_SAMPLE_STAGE;

  // ---------------------------------------------------------------------------
  // Saturation of the rounded sum
  // ---------------------------------------------------------------------------
  function [VL_SAMPLE_W-1:0] act_sat;
    input [ACT_SUM_W-VL_ACC_GUARD-1:0] value;
    begin
      if (!value[ACT_SUM_W-VL_ACC_GUARD-1] && (|value[ACT_SUM_W-VL_ACC_GUARD-2:VL_SAMPLE_W-1])) begin
        act_sat = ACT_SAMPLE_MAX;
      end else if (value[ACT_SUM_W-VL_ACC_GUARD-1] && !(&value[ACT_SUM_W-VL_ACC_GUARD-2:VL_SAMPLE_W-1])) begin
        act_sat = ACT_SAMPLE_MIN;
      end else begin
        act_sat = value[VL_SAMPLE_W-1:0];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Slot valid line
  // ---------------------------------------------------------------------------
  reg  [ACT_VALID_LEN-1:0] act_valid_line;
  wire                     act_valid_s79;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_valid_line <= {ACT_VALID_LEN{1'b0}};
    end else begin
      act_valid_line <= {act_valid_line[ACT_VALID_LEN-2:0], u_valid};
    end
  end

  assign act_valid_s79 = act_valid_line[ACT_VALID_LEN-1];

  // ---------------------------------------------------------------------------
  // Mode and bank lines
  // ---------------------------------------------------------------------------
  reg                                act_bank_s18;
  reg  [           ACT_BANK_LEN-1:0] act_bank_line;
  reg  [         ACT_BYPASS_LEN-1:0] act_bypass_line;
  reg  [            ACT_LIM_LEN-1:0] act_lim_on_line;
  reg  [ACT_LIM_LEN*VL_THRESH_W-1:0] act_level_line;

  wire                               act_bank_s35;
  wire                               act_bypass_s43;
  wire                               act_lim_on_s44;
  wire [            VL_THRESH_W-1:0] act_level_s44;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_bank_s18    <= 1'b0;
      act_bank_line   <= {ACT_BANK_LEN{1'b0}};
      act_bypass_line <= {ACT_BYPASS_LEN{1'b0}};
      act_lim_on_line <= {ACT_LIM_LEN{1'b0}};
      act_level_line  <= {ACT_LIM_LEN{VL_LIMIT_RESET}};
    end else begin
      act_bank_s18    <= seq_coef_bank;
      act_bank_line   <= {act_bank_line[ACT_BANK_LEN-2:0], act_bank_s18};
      act_bypass_line <= {act_bypass_line[ACT_BYPASS_LEN-2:0], reg_dpd_bypass};
      act_lim_on_line <= {act_lim_on_line[ACT_LIM_LEN-2:0], reg_lim_en & ~reg_dpd_bypass};
      act_level_line  <= {act_level_line[(ACT_LIM_LEN-1)*VL_THRESH_W-1:0], reg_lim_level};
    end
  end

  assign act_bank_s35   = act_bank_line[ACT_BANK_LEN-1];
  assign act_bypass_s43 = act_bypass_line[ACT_BYPASS_LEN-1];
  assign act_lim_on_s44 = act_lim_on_line[ACT_LIM_LEN-1];
  assign act_level_s44  = act_level_line[(ACT_LIM_LEN-1)*VL_THRESH_W+:VL_THRESH_W];

  // ---------------------------------------------------------------------------
  // Coefficient write delay
  // ---------------------------------------------------------------------------
  // Writes reach the banks ACT_WR_DELAY cycles late, the distance from the
  // bank sample to the coefficient register, so every slot reads its bank as
  // it stood when the bank was sampled. Without the delay a host write to
  // the old bank just after a swap would reach slots still in flight on it.
  reg  [           ACT_WR_DELAY-1:0] act_wr_valid_line;
  reg  [           ACT_WR_DELAY-1:0] act_wr_bank_line;
  reg  [ACT_WR_DELAY*VL_COEF_AW-1:0] act_wr_index_line;
  reg  [  ACT_WR_DELAY*ACT_IQ_W-1:0] act_wr_data_line;

  wire [              ACT_TERMS-1:0] act_wr_in_hit;
  wire                               act_wr_mapped;
  wire                               act_wr_land_valid;
  wire                               act_wr_land_bank;
  wire [             VL_COEF_AW-1:0] act_wr_land_index;
  wire [               ACT_IQ_W-1:0] act_wr_land_data;

  assign act_wr_mapped = |act_wr_in_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_wr_valid_line <= {ACT_WR_DELAY{1'b0}};
      act_wr_bank_line  <= {ACT_WR_DELAY{1'b0}};
    end else begin
      act_wr_valid_line <= {act_wr_valid_line[ACT_WR_DELAY-2:0], coef_wr_en & act_wr_mapped};
      act_wr_bank_line  <= {act_wr_bank_line[ACT_WR_DELAY-2:0], coef_wr_bank};
    end
  end

  always @(posedge clk) begin
    act_wr_index_line <= {act_wr_index_line[(ACT_WR_DELAY-1)*VL_COEF_AW-1:0], coef_wr_index};
    act_wr_data_line  <= {act_wr_data_line[(ACT_WR_DELAY-1)*ACT_IQ_W-1:0], coef_wr_data};
  end

  assign act_wr_land_valid = act_wr_valid_line[ACT_WR_DELAY-1];
  assign act_wr_land_bank  = act_wr_bank_line[ACT_WR_DELAY-1];
  assign act_wr_land_index = act_wr_index_line[(ACT_WR_DELAY-1)*VL_COEF_AW+:VL_COEF_AW];
  assign act_wr_land_data  = act_wr_data_line[(ACT_WR_DELAY-1)*ACT_IQ_W+:ACT_IQ_W];

  // ---------------------------------------------------------------------------
  // Coefficient banks, entry = (k-1) * DPD_MEMORY + m
  // ---------------------------------------------------------------------------
  wire [ACT_BANK_W-1:0] act_coef_bank0;
  wire [ACT_BANK_W-1:0] act_coef_bank1;
  wire [ ACT_TERMS-1:0] act_rd_hit;
  wire [ ACT_TERMS-1:0] act_nwt_hit;

  genvar order;
  genvar mem;
  generate
    for (order = 1; order <= DPD_ORDER; order = order + 1) begin : g_coef_order
      for (mem = 0; mem < DPD_MEMORY; mem = mem + 1) begin : g_coef_mem
        localparam integer ENTRY = (order - 1) * DPD_MEMORY + mem;
        localparam integer INDEX_INT = (order - 1) * VL_COEF_STRIDE + mem;
        localparam [VL_COEF_AW-1:0] INDEX = INDEX_INT[VL_COEF_AW-1:0];
        localparam [ACT_IQ_W-1:0] RESET0 = (ENTRY == 0) ? ACT_COEF_ONE : {ACT_IQ_W{1'b0}};

        reg  [ACT_IQ_W-1:0] act_coef0;
        reg  [ACT_IQ_W-1:0] act_coef1;
        wire                act_wr_hit;

        assign act_wr_hit = act_wr_land_valid && (act_wr_land_index == INDEX);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            act_coef0 <= RESET0;
            act_coef1 <= {ACT_IQ_W{1'b0}};
          end else if (act_wr_hit && !act_wr_land_bank) begin
            act_coef0 <= act_wr_land_data;
          end else if (act_wr_hit && act_wr_land_bank) begin
            act_coef1 <= act_wr_land_data;
          end
        end

        assign act_coef_bank0[ENTRY*ACT_IQ_W+:ACT_IQ_W] = act_coef0;
        assign act_coef_bank1[ENTRY*ACT_IQ_W+:ACT_IQ_W] = act_coef1;
        assign act_wr_in_hit[ENTRY] = (coef_wr_index == INDEX);
        assign act_rd_hit[ENTRY] = (coef_rd_index == INDEX);
        assign act_nwt_hit[ENTRY] = (nwt_coef_rd_index == INDEX);
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Coefficient read
  // ---------------------------------------------------------------------------
  // Writes still in the delay line are forwarded, newest last, so a read
  // always returns the last value written.
  wire [ACT_WR_DELAY-1:0] act_fwd_hit;
  reg  [    ACT_IQ_W-1:0] act_rd_word;

  genvar stage;
  generate
    for (stage = 0; stage < ACT_WR_DELAY; stage = stage + 1) begin : g_fwd
      assign act_fwd_hit[stage] = act_wr_valid_line[stage] &&
          (act_wr_bank_line[stage] == coef_rd_bank) &&
          (act_wr_index_line[stage*VL_COEF_AW+:VL_COEF_AW] == coef_rd_index);
    end
  endgenerate

  integer entry;
  integer pending;

  always @(*) begin
    act_rd_word = {ACT_IQ_W{1'b0}};
    for (entry = 0; entry < ACT_TERMS; entry = entry + 1) begin
      if (act_rd_hit[entry]) begin
        act_rd_word = coef_rd_bank ? act_coef_bank1[entry*ACT_IQ_W+:ACT_IQ_W] :
            act_coef_bank0[entry*ACT_IQ_W+:ACT_IQ_W];
      end
    end
    for (pending = ACT_WR_DELAY - 1; pending >= 0; pending = pending - 1) begin
      if (act_fwd_hit[pending]) begin
        act_rd_word = act_wr_data_line[pending*ACT_IQ_W+:ACT_IQ_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_coef_rd_data <= {ACT_IQ_W{1'b0}};
    end else begin
      act_coef_rd_data <= act_rd_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine read of the committed set
  // ---------------------------------------------------------------------------
  // The engine reads only the committed bank, which no write reaches, so
  // this port needs no forwarding.
  reg     [ACT_IQ_W-1:0] act_nwt_word;
  integer                nwt_entry;

  always @(*) begin
    act_nwt_word = {ACT_IQ_W{1'b0}};
    for (nwt_entry = 0; nwt_entry < ACT_TERMS; nwt_entry = nwt_entry + 1) begin
      if (act_nwt_hit[nwt_entry]) begin
        act_nwt_word = nwt_coef_rd_bank ? act_coef_bank1[nwt_entry*ACT_IQ_W+:ACT_IQ_W] :
            act_coef_bank0[nwt_entry*ACT_IQ_W+:ACT_IQ_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_nwt_rd_data <= {ACT_IQ_W{1'b0}};
    end else begin
      act_nwt_rd_data <= act_nwt_word;
    end
  end

  // ---------------------------------------------------------------------------
  // Basis terms
  // ---------------------------------------------------------------------------
  wire [   ACT_IQ_W-1:0] act_u_in;
  wire [ACT_BASIS_W-1:0] act_basis_s36;

  assign act_u_in = u_valid ? {u_q, u_i} : {ACT_IQ_W{1'b0}};

  vl_basis #(
      .DPD_ORDER(DPD_ORDER)
  ) u_basis (
      .clk       (clk),
      .basis_in_i(act_u_in[VL_SAMPLE_W-1:0]),
      .basis_in_q(act_u_in[ACT_IQ_W-1:VL_SAMPLE_W]),
      .basis_out (act_basis_s36)
  );

  // ---------------------------------------------------------------------------
  // Basis fill after reset
  // ---------------------------------------------------------------------------
  // The basis pipeline has no reset. Its first VL_BASIS_LAT outputs after a
  // reset belong to slots from before it and enter the taps as zero.
  reg  [ACT_FILL_W-1:0] act_fill_cnt;
  wire                  act_basis_live;

  assign act_basis_live = (act_fill_cnt == ACT_FILL_DONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_fill_cnt <= {ACT_FILL_W{1'b0}};
    end else if (!act_basis_live) begin
      act_fill_cnt <= act_fill_cnt + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Basis taps, tap m = slot n - m
  // ---------------------------------------------------------------------------
  wire [DPD_MEMORY*ACT_BASIS_W-1:0] act_tap_s36;
  wire [DPD_MEMORY*ACT_BASIS_W-1:0] act_tap_cross_s36;
  wire [           ACT_BASIS_W-1:0] act_tap_in;

  assign act_tap_in = act_basis_live ? act_basis_s36 : {ACT_BASIS_W{1'b0}};

  // Tap 0 is the basis register itself. The older taps need no reset. While
  // the basis refills after a reset, zeros shift through every tap before
  // the first live term arrives.
  //
  // The cross products read a second line of the older taps, so that each
  // tap register drives one multiplier. The second line is reset, so that
  // synthesis does not merge it with the first, and the two agree once the
  // zeros of the refill have passed.
  generate
    if (DPD_MEMORY == 1) begin : g_tap_one
      assign act_tap_s36       = act_tap_in;
      assign act_tap_cross_s36 = act_tap_in;
    end else if (DPD_MEMORY == 2) begin : g_tap_two
      reg [ACT_BASIS_W-1:0] act_tap_old;
      reg [ACT_BASIS_W-1:0] act_tap_cross_old;

      always @(posedge clk) begin
        act_tap_old <= act_tap_in;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_tap_cross_old <= {ACT_BASIS_W{1'b0}};
        end else begin
          act_tap_cross_old <= act_tap_in;
        end
      end

      assign act_tap_s36       = {act_tap_old, act_tap_in};
      assign act_tap_cross_s36 = {act_tap_cross_old, act_tap_in};
    end else begin : g_tap_line
      reg [(DPD_MEMORY-1)*ACT_BASIS_W-1:0] act_tap_old;
      reg [(DPD_MEMORY-1)*ACT_BASIS_W-1:0] act_tap_cross_old;

      always @(posedge clk) begin
        act_tap_old <= {act_tap_old[(DPD_MEMORY-2)*ACT_BASIS_W-1:0], act_tap_in};
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_tap_cross_old <= {((DPD_MEMORY - 1) * ACT_BASIS_W) {1'b0}};
        end else begin
          act_tap_cross_old <= {act_tap_cross_old[(DPD_MEMORY-2)*ACT_BASIS_W-1:0], act_tap_in};
        end
      end

      assign act_tap_s36       = {act_tap_old, act_tap_in};
      assign act_tap_cross_s36 = {act_tap_cross_old, act_tap_in};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Coefficient set of the slot
  // ---------------------------------------------------------------------------
  reg [ACT_BANK_W-1:0] act_coef_s36;
  reg [ACT_BANK_W-1:0] act_coef_cross_s36;

  always @(posedge clk) begin
    if (act_bank_s35) begin
      act_coef_s36 <= act_coef_bank1;
    end else begin
      act_coef_s36 <= act_coef_bank0;
    end
  end

  // Copy for the cross products, reset so that synthesis keeps it apart.
  // It equals act_coef_s36 from the first clock after reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_coef_cross_s36 <= {ACT_BANK_W{1'b0}};
    end else if (act_bank_s35) begin
      act_coef_cross_s36 <= act_coef_bank1;
    end else begin
      act_coef_cross_s36 <= act_coef_bank0;
    end
  end

  // ---------------------------------------------------------------------------
  // Products and terms
  // ---------------------------------------------------------------------------
  wire [ACT_LEAVES*ACT_SUM_W-1:0] act_leaf_re;
  wire [ACT_LEAVES*ACT_SUM_W-1:0] act_leaf_im;

  generate
    for (order = 1; order <= DPD_ORDER; order = order + 1) begin : g_order
      for (mem = 0; mem < DPD_MEMORY; mem = mem + 1) begin : g_mem
        localparam integer ENTRY = (order - 1) * DPD_MEMORY + mem;
        localparam integer TAP = mem * DPD_ORDER + order - 1;
        localparam integer SHIFT = (order == 1) ? ACT_SHIFT_1 : ACT_SHIFT_K;

        wire signed [            VL_COEF_W-1:0] act_a_re;
        wire signed [            VL_COEF_W-1:0] act_a_im;
        wire signed [          VL_SAMPLE_W-1:0] act_b_re;
        wire signed [          VL_SAMPLE_W-1:0] act_b_im;
        wire signed [            VL_COEF_W-1:0] act_cross_a_re;
        wire signed [            VL_COEF_W-1:0] act_cross_a_im;
        wire signed [          VL_SAMPLE_W-1:0] act_cross_b_re;
        wire signed [          VL_SAMPLE_W-1:0] act_cross_b_im;
        wire signed [           ACT_PROD_W-1:0] act_rr;
        wire signed [           ACT_PROD_W-1:0] act_ii;
        wire signed [           ACT_PROD_W-1:0] act_ri;
        wire signed [           ACT_PROD_W-1:0] act_ir;
        wire        [           ACT_PART_W-1:0] act_rr_part;
        wire        [           ACT_PART_W-1:0] act_ii_part;
        wire        [           ACT_PART_W-1:0] act_ri_part;
        wire        [           ACT_PART_W-1:0] act_ir_part;
        wire        [ACT_PROD_W-ACT_PART_W-1:0] act_rr_sign_unused;
        wire        [ACT_PROD_W-ACT_PART_W-1:0] act_ii_sign_unused;
        wire        [ACT_PROD_W-ACT_PART_W-1:0] act_ri_sign_unused;
        wire        [ACT_PROD_W-ACT_PART_W-1:0] act_ir_sign_unused;

        reg         [           ACT_PART_W-1:0] act_rr_s37;
        reg         [           ACT_PART_W-1:0] act_ii_s37;
        reg         [           ACT_PART_W-1:0] act_ri_s37;
        reg         [           ACT_PART_W-1:0] act_ir_s37;
        reg         [           ACT_TERM_W-1:0] act_term_re_s38;
        reg         [           ACT_TERM_W-1:0] act_term_im_s38;

        assign act_a_re = $signed(act_coef_s36[ENTRY*ACT_IQ_W+:VL_COEF_W]);
        assign act_a_im = $signed(act_coef_s36[ENTRY*ACT_IQ_W+VL_COEF_W+:VL_COEF_W]);
        assign act_b_re = $signed(act_tap_s36[TAP*ACT_IQ_W+:VL_SAMPLE_W]);
        assign act_b_im = $signed(act_tap_s36[TAP*ACT_IQ_W+VL_SAMPLE_W+:VL_SAMPLE_W]);
        assign act_cross_a_re = $signed(act_coef_cross_s36[ENTRY*ACT_IQ_W+:VL_COEF_W]);
        assign act_cross_a_im = $signed(act_coef_cross_s36[ENTRY*ACT_IQ_W+VL_COEF_W+:VL_COEF_W]);
        assign act_cross_b_re = $signed(act_tap_cross_s36[TAP*ACT_IQ_W+:VL_SAMPLE_W]);
        assign act_cross_b_im = $signed(act_tap_cross_s36[TAP*ACT_IQ_W+VL_SAMPLE_W+:VL_SAMPLE_W]);

        assign act_rr = act_a_re * act_b_re;
        assign act_ii = act_a_im * act_b_im;
        assign act_ri = act_cross_a_re * act_cross_b_im;
        assign act_ir = act_cross_a_im * act_cross_b_re;

        assign {act_rr_sign_unused, act_rr_part} = $unsigned(act_rr >>> SHIFT);
        assign {act_ii_sign_unused, act_ii_part} = $unsigned(act_ii >>> SHIFT);
        assign {act_ri_sign_unused, act_ri_part} = $unsigned(act_ri >>> SHIFT);
        assign {act_ir_sign_unused, act_ir_part} = $unsigned(act_ir >>> SHIFT);

        always @(posedge clk) begin
          act_rr_s37 <= act_rr_part;
          act_ii_s37 <= act_ii_part;
          act_ri_s37 <= act_ri_part;
          act_ir_s37 <= act_ir_part;
        end

        // A shifted product lies in -2^21 to +2^21, and +2^21 comes only
        // from -32768 * -32768. Two of them make a t_im of 2^22, so the
        // parts are sign-extended to a 24-bit term.
        always @(posedge clk) begin
          act_term_re_s38 <= {act_rr_s37[ACT_PART_W-1], act_rr_s37} -
              {act_ii_s37[ACT_PART_W-1], act_ii_s37};
          act_term_im_s38 <= {act_ri_s37[ACT_PART_W-1], act_ri_s37} +
              {act_ir_s37[ACT_PART_W-1], act_ir_s37};
        end

        assign act_leaf_re[ENTRY*ACT_SUM_W+:ACT_SUM_W] = {
          {ACT_TREE_LEVELS{act_term_re_s38[ACT_TERM_W-1]}}, act_term_re_s38
        };
        assign act_leaf_im[ENTRY*ACT_SUM_W+:ACT_SUM_W] = {
          {ACT_TREE_LEVELS{act_term_im_s38[ACT_TERM_W-1]}}, act_term_im_s38
        };
      end
    end
  endgenerate

  // The rounding constant of v takes the first free leaf, so the tree
  // delivers sum + 4 and no separate add is needed.
  genvar leaf;
  generate
    for (leaf = ACT_TERMS; leaf < ACT_LEAVES; leaf = leaf + 1) begin : g_leaf_const
      localparam [ACT_SUM_W-1:0] CONST = (leaf == ACT_TERMS) ? ACT_ROUND : {ACT_SUM_W{1'b0}};

      assign act_leaf_re[leaf*ACT_SUM_W+:ACT_SUM_W] = CONST;
      assign act_leaf_im[leaf*ACT_SUM_W+:ACT_SUM_W] = CONST;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Adder tree, node n at slot n - 1, root n = 1
  // ---------------------------------------------------------------------------
  // The root add has no register of its own. It feeds the saturating select
  // below, which holds no second add.
  reg  [(ACT_LEAVES-1)*ACT_SUM_W-1:ACT_SUM_W] act_node_re;
  reg  [(ACT_LEAVES-1)*ACT_SUM_W-1:ACT_SUM_W] act_node_im;
  wire [                       ACT_SUM_W-1:0] act_sum_re_s43;
  wire [                       ACT_SUM_W-1:0] act_sum_im_s43;

  genvar node;
  generate
    for (node = 1; node < ACT_LEAVES; node = node + 1) begin : g_node
      wire [ACT_SUM_W-1:0] act_left_re;
      wire [ACT_SUM_W-1:0] act_left_im;
      wire [ACT_SUM_W-1:0] act_right_re;
      wire [ACT_SUM_W-1:0] act_right_im;

      if (2 * node >= ACT_LEAVES) begin : g_from_leaves
        assign act_left_re  = act_leaf_re[(2*node-ACT_LEAVES)*ACT_SUM_W+:ACT_SUM_W];
        assign act_left_im  = act_leaf_im[(2*node-ACT_LEAVES)*ACT_SUM_W+:ACT_SUM_W];
        assign act_right_re = act_leaf_re[(2*node+1-ACT_LEAVES)*ACT_SUM_W+:ACT_SUM_W];
        assign act_right_im = act_leaf_im[(2*node+1-ACT_LEAVES)*ACT_SUM_W+:ACT_SUM_W];
      end else begin : g_from_nodes
        assign act_left_re  = act_node_re[(2*node-1)*ACT_SUM_W+:ACT_SUM_W];
        assign act_left_im  = act_node_im[(2*node-1)*ACT_SUM_W+:ACT_SUM_W];
        assign act_right_re = act_node_re[(2*node)*ACT_SUM_W+:ACT_SUM_W];
        assign act_right_im = act_node_im[(2*node)*ACT_SUM_W+:ACT_SUM_W];
      end

      if (node == 1) begin : g_root
        assign act_sum_re_s43 = act_left_re + act_right_re;
        assign act_sum_im_s43 = act_left_im + act_right_im;
      end else begin : g_inner
        always @(posedge clk) begin
          act_node_re[(node-1)*ACT_SUM_W+:ACT_SUM_W] <= act_left_re + act_right_re;
          act_node_im[(node-1)*ACT_SUM_W+:ACT_SUM_W] <= act_left_im + act_right_im;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sample line for bypass, from order-1 tap 0
  // ---------------------------------------------------------------------------
  reg  [ACT_U_LEN*ACT_IQ_W-1:0] act_u_line;
  wire [          ACT_IQ_W-1:0] act_u_s43;

  always @(posedge clk) begin
    act_u_line <= {act_u_line[(ACT_U_LEN-1)*ACT_IQ_W-1:0], act_tap_s36[ACT_IQ_W-1:0]};
  end

  assign act_u_s43 = act_u_line[(ACT_U_LEN-1)*ACT_IQ_W+:ACT_IQ_W];

  // ---------------------------------------------------------------------------
  // Scaled sum or bypass sample
  // ---------------------------------------------------------------------------
  wire [ACT_SUM_W-VL_ACC_GUARD-1:0] act_value_re;
  wire [ACT_SUM_W-VL_ACC_GUARD-1:0] act_value_im;
  wire [          VL_ACC_GUARD-1:0] act_re_frac_unused;
  wire [          VL_ACC_GUARD-1:0] act_im_frac_unused;

  reg  [              ACT_IQ_W-1:0] act_w_s44;

  assign {act_value_re, act_re_frac_unused} = act_sum_re_s43;
  assign {act_value_im, act_im_frac_unused} = act_sum_im_s43;

  // A bypassed sample goes through the limiter with the limit off, which
  // passes it unchanged, so no second sample line is needed.
  always @(posedge clk) begin
    if (act_bypass_s43) begin
      act_w_s44 <= act_u_s43;
    end else begin
      act_w_s44 <= {act_sat(act_value_im), act_sat(act_value_re)};
    end
  end

  // ---------------------------------------------------------------------------
  // Limiter
  // ---------------------------------------------------------------------------
  wire [VL_SAMPLE_W-1:0] act_lim_i_s79;
  wire [VL_SAMPLE_W-1:0] act_lim_q_s79;
  wire                   act_lim_clip_s79;

  vl_act_lim u_lim (
      .clk         (clk),
      .rst_n       (rst_n),
      .lim_in_on   (act_lim_on_s44),
      .lim_in_level(act_level_s44),
      .lim_in_i    (act_w_s44[VL_SAMPLE_W-1:0]),
      .lim_in_q    (act_w_s44[ACT_IQ_W-1:VL_SAMPLE_W]),
      .lim_out_i   (act_lim_i_s79),
      .lim_out_q   (act_lim_q_s79),
      .lim_out_clip(act_lim_clip_s79)
  );

  // ---------------------------------------------------------------------------
  // Output alignment
  // ---------------------------------------------------------------------------
  wire [ACT_IQ_W:0] act_pad_s79;

  generate
    if (ACT_PAD_LEN == 0) begin : g_no_pad
      assign act_pad_s79 = {act_lim_clip_s79, act_lim_q_s79, act_lim_i_s79};
    end else begin : g_pad
      reg [ACT_PAD_LEN*(ACT_IQ_W+1)-1:0] act_pad_line;

      if (ACT_PAD_LEN == 1) begin : g_one
        always @(posedge clk) begin
          act_pad_line <= {act_lim_clip_s79, act_lim_q_s79, act_lim_i_s79};
        end
      end else begin : g_line
        always @(posedge clk) begin
          act_pad_line <= {
            act_pad_line[(ACT_PAD_LEN-1)*(ACT_IQ_W+1)-1:0],
            act_lim_clip_s79,
            act_lim_q_s79,
            act_lim_i_s79
          };
        end
      end

      assign act_pad_s79 = act_pad_line[(ACT_PAD_LEN-1)*(ACT_IQ_W+1)+:ACT_IQ_W+1];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_y_valid  <= 1'b0;
      act_y_i      <= {VL_SAMPLE_W{1'b0}};
      act_y_q      <= {VL_SAMPLE_W{1'b0}};
      act_lim_clip <= 1'b0;
    end else if (act_valid_s79) begin
      act_y_valid  <= 1'b1;
      act_y_i      <= act_pad_s79[VL_SAMPLE_W-1:0];
      act_y_q      <= act_pad_s79[ACT_IQ_W-1:VL_SAMPLE_W];
      act_lim_clip <= act_pad_s79[ACT_IQ_W];
    end else begin
      act_y_valid  <= 1'b0;
      act_y_i      <= {VL_SAMPLE_W{1'b0}};
      act_y_q      <= {VL_SAMPLE_W{1'b0}};
      act_lim_clip <= 1'b0;
    end
  end

endmodule
