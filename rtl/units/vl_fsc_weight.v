// ============================================================================
// vl_fsc_weight.v : carrier weight seeding, stepping and normalization
// ============================================================================
module vl_fsc_weight #(
    parameter integer NUM_CARRIERS = 8
) (
    input wire clk,
    input wire rst_n,

    // job
    input  wire       wgt_start,
    input  wire       wgt_mode,
    output reg        wgt_done,

    // carrier sets
    input wire [NUM_CARRIERS*16-1:0] reg_sh_budget,
    input wire [   NUM_CARRIERS-1:0] reg_sh_enable,
    input wire [   NUM_CARRIERS-1:0] reg_act_enable,
    input wire [NUM_CARRIERS*16-1:0] fsc_weight,

    // step flags
    input wire [NUM_CARRIERS-1:0] wgt_live,
    input wire [NUM_CARRIERS-1:0] wgt_over_share,
    input wire [             7:0] wgt_step,

    // result, held until the next job
    output reg [NUM_CARRIERS*16-1:0] wgt_weight
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam integer WGT_CAR_W = $clog2(VL_MAX_CARRIERS);
  localparam integer WGT_SUM_W = VL_FSC_VALUE_W + WGT_CAR_W;
  localparam integer WGT_TRIAL_W = WGT_SUM_W + 1;
  localparam integer WGT_FRAC = 14;
  localparam integer WGT_QUOT_W = WGT_FRAC + 1;
  localparam integer WGT_STEP_W = $clog2(WGT_QUOT_W);
  localparam integer WGT_FACTOR_W = VL_FSC_STEP_W + 1;

  localparam integer WGT_CARRIERS_M1 = NUM_CARRIERS - 1;

  localparam [WGT_CAR_W-1:0] WGT_LAST_CAR = WGT_CARRIERS_M1[WGT_CAR_W-1:0];
  localparam [WGT_STEP_W-1:0] WGT_LAST_STEP = WGT_FRAC[WGT_STEP_W-1:0];
  localparam [WGT_FACTOR_W-1:0] WGT_UNITY = 1 << VL_FSC_STEP_W;
  localparam integer WGT_FLOOR_LOG2 = VL_FSC_STEP_W + 1;
  localparam [VL_FSC_VALUE_W-1:0] WGT_FLOOR = 1 << WGT_FLOOR_LOG2;

  localparam WGT_MODE_COMMIT = 1'b0;

  localparam [2:0] WGT_IDLE = 3'd0;
  localparam [2:0] WGT_BSUM = 3'd1;
  localparam [2:0] WGT_SEED = 3'd2;
  localparam [2:0] WGT_SCALE = 3'd3;
  localparam [2:0] WGT_VSUM = 3'd4;
  localparam [2:0] WGT_NORM = 3'd5;

  // ---------------------------------------------------------------------------
  // Carrier selects
  // ---------------------------------------------------------------------------
  reg  [                            2:0] wgt_state;
  reg  [                  WGT_CAR_W-1:0] wgt_car;
  wire                                   wgt_last_car;
  reg  [NUM_CARRIERS*VL_FSC_VALUE_W-1:0] wgt_value;
  reg                                    wgt_kept_on;

  wire [                VL_BUDGET_W-1:0] wgt_budget_car[0:VL_MAX_CARRIERS-1];
  wire [                VL_WEIGHT_W-1:0] wgt_weight_car[0:VL_MAX_CARRIERS-1];
  wire [             VL_FSC_VALUE_W-1:0] wgt_value_car [0:VL_MAX_CARRIERS-1];
  wire                                   wgt_sh_en_car [0:VL_MAX_CARRIERS-1];
  wire                                   wgt_act_en_car[0:VL_MAX_CARRIERS-1];
  wire                                   wgt_live_car  [0:VL_MAX_CARRIERS-1];
  wire                                   wgt_over_car  [0:VL_MAX_CARRIERS-1];

  assign wgt_last_car = (wgt_car == WGT_LAST_CAR);

  genvar car;
  generate
    for (car = 0; car < VL_MAX_CARRIERS; car = car + 1) begin : g_car
      if (car < NUM_CARRIERS) begin : g_used
        assign wgt_budget_car[car] = reg_sh_budget[VL_BUDGET_W*car+:VL_BUDGET_W];
        assign wgt_weight_car[car] = fsc_weight[VL_WEIGHT_W*car+:VL_WEIGHT_W];
        assign wgt_value_car[car]  = wgt_value[VL_FSC_VALUE_W*car+:VL_FSC_VALUE_W];
        assign wgt_sh_en_car[car]  = reg_sh_enable[car];
        assign wgt_act_en_car[car] = reg_act_enable[car];
        assign wgt_live_car[car]   = wgt_live[car];
        assign wgt_over_car[car]   = wgt_over_share[car];
      end else begin : g_unused
        assign wgt_budget_car[car] = {VL_BUDGET_W{1'b0}};
        assign wgt_weight_car[car] = {VL_WEIGHT_W{1'b0}};
        assign wgt_value_car[car]  = {VL_FSC_VALUE_W{1'b0}};
        assign wgt_sh_en_car[car]  = 1'b0;
        assign wgt_act_en_car[car] = 1'b0;
        assign wgt_live_car[car]   = 1'b0;
        assign wgt_over_car[car]   = 1'b0;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Shift-subtract divider, floor(num * 2^14 / den)
  // ---------------------------------------------------------------------------
  reg  [     WGT_SUM_W-1:0] wgt_den;
  reg  [     WGT_SUM_W-1:0] wgt_rem;
  reg  [    WGT_QUOT_W-2:0] wgt_quot;
  reg  [    WGT_STEP_W-1:0] wgt_step_cnt;

  reg  [VL_FSC_VALUE_W-1:0] wgt_num;
  wire [     WGT_CAR_W-1:0] wgt_num_car;
  wire                      wgt_num_seed;
  wire [   WGT_TRIAL_W-1:0] wgt_trial;
  wire [     WGT_TRIAL_W:0] wgt_diff;
  wire                      wgt_fits;
  wire [   VL_WEIGHT_W-1:0] wgt_quotient;
  wire                      wgt_last_step;

  // The dividend is selected a cycle ahead, for the carrier that divides
  // next, so that the carrier select stays out of the subtract stage.
  assign wgt_num_car  = ((wgt_state == WGT_SEED) || (wgt_state == WGT_NORM)) ? wgt_car + 1'b1 :
                                                                               {WGT_CAR_W{1'b0}};
  assign wgt_num_seed = (wgt_state == WGT_BSUM) || (wgt_state == WGT_SEED);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_num <= {VL_FSC_VALUE_W{1'b0}};
    end else if (wgt_num_seed) begin
      wgt_num <= {{VL_FSC_VALUE_W - VL_BUDGET_W{1'b0}}, wgt_budget_car[wgt_num_car]};
    end else begin
      wgt_num <= wgt_value_car[wgt_num_car];
    end
  end

  // The first step compares the dividend itself, because the quotient reaches
  // 2^14 when one carrier holds the whole sum.
  assign wgt_trial = (wgt_step_cnt == {WGT_STEP_W{1'b0}}) ? {{WGT_TRIAL_W - VL_FSC_VALUE_W{1'b0}}, wgt_num}
                                                          : {wgt_rem, 1'b0};
  assign wgt_diff = {1'b0, wgt_trial} - {2'b00, wgt_den};
  assign wgt_fits = !wgt_diff[WGT_TRIAL_W];
  assign wgt_quotient = (wgt_den == {WGT_SUM_W{1'b0}}) ? {VL_WEIGHT_W{1'b0}}
                                                       : {{VL_WEIGHT_W - WGT_QUOT_W{1'b0}}, wgt_quot, wgt_fits};
  assign wgt_last_step = (wgt_step_cnt == WGT_LAST_STEP);

  // ---------------------------------------------------------------------------
  // Weight step products
  // ---------------------------------------------------------------------------
  reg  [  WGT_FACTOR_W-1:0] wgt_factor_down;
  reg  [  WGT_FACTOR_W-1:0] wgt_factor_up;
  reg  [  WGT_FACTOR_W-1:0] wgt_factor_s0;
  reg                       wgt_prod_valid_s1;
  reg                       wgt_prod_floor_s1;
  reg  [     WGT_CAR_W-1:0] wgt_prod_car_s1;
  reg  [VL_FSC_VALUE_W-1:0] wgt_prod_s1;
  wire                      wgt_prod_small_s1;
  wire [VL_FSC_VALUE_W-1:0] wgt_prod_value_s1;

  always @* begin
    if (!wgt_act_en_car[wgt_car]) wgt_factor_s0 = {WGT_FACTOR_W{1'b0}};
    else if (!wgt_live_car[wgt_car]) wgt_factor_s0 = WGT_UNITY;
    else if (wgt_over_car[wgt_car]) wgt_factor_s0 = wgt_factor_down;
    else wgt_factor_s0 = wgt_factor_up;
  end

  // Every enabled value is raised to 512, so no weight normalizes to zero
  assign wgt_prod_small_s1 = (wgt_prod_s1[VL_FSC_VALUE_W-1:WGT_FLOOR_LOG2] ==
                              {VL_FSC_VALUE_W - WGT_FLOOR_LOG2{1'b0}});
  assign wgt_prod_value_s1 = (wgt_prod_floor_s1 && wgt_prod_small_s1) ? WGT_FLOOR : wgt_prod_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_prod_valid_s1 <= 1'b0;
      wgt_prod_floor_s1 <= 1'b0;
      wgt_prod_car_s1   <= {WGT_CAR_W{1'b0}};
      wgt_prod_s1       <= {VL_FSC_VALUE_W{1'b0}};
    end else begin
      wgt_prod_valid_s1 <= (wgt_state == WGT_SCALE);
      wgt_prod_floor_s1 <= wgt_act_en_car[wgt_car];
      wgt_prod_car_s1 <= wgt_car;
      wgt_prod_s1 <= wgt_weight_car[wgt_car] * wgt_factor_s0;
    end
  end

  // Divider step, in both dividing states
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_step_cnt <= {WGT_STEP_W{1'b0}};
      wgt_rem      <= {WGT_SUM_W{1'b0}};
      wgt_quot     <= {WGT_QUOT_W - 1{1'b0}};
    end else if ((wgt_state == WGT_IDLE) && wgt_start) begin
      wgt_step_cnt <= {WGT_STEP_W{1'b0}};
    end else if ((wgt_state == WGT_SEED) || (wgt_state == WGT_NORM)) begin
      wgt_rem      <= wgt_fits ? wgt_diff[WGT_SUM_W-1:0] : wgt_trial[WGT_SUM_W-1:0];
      wgt_quot     <= {wgt_quot[WGT_QUOT_W-3:0], wgt_fits};
      wgt_step_cnt <= wgt_last_step ? {WGT_STEP_W{1'b0}} : wgt_step_cnt + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_state       <= WGT_IDLE;
      wgt_car         <= {WGT_CAR_W{1'b0}};
      wgt_den         <= {WGT_SUM_W{1'b0}};
      wgt_value       <= {NUM_CARRIERS * VL_FSC_VALUE_W{1'b0}};
      wgt_kept_on     <= 1'b0;
      wgt_factor_down <= WGT_UNITY;
      wgt_factor_up   <= WGT_UNITY;
      wgt_weight      <= {NUM_CARRIERS * VL_WEIGHT_W{1'b0}};
      wgt_done        <= 1'b0;
    end else begin
      wgt_done <= 1'b0;

      case (wgt_state)
        WGT_IDLE: begin
          if (wgt_start) begin
            wgt_car         <= {WGT_CAR_W{1'b0}};
            wgt_den         <= {WGT_SUM_W{1'b0}};
            wgt_kept_on     <= 1'b0;
            wgt_factor_down <= WGT_UNITY - {1'b0, wgt_step};
            wgt_factor_up   <= WGT_UNITY + {1'b0, wgt_step};
            wgt_state       <= (wgt_mode == WGT_MODE_COMMIT) ? WGT_BSUM : WGT_SCALE;
          end
        end

        // budget sum and kept weights
        WGT_BSUM: begin
          if (wgt_sh_en_car[wgt_car]) begin
            wgt_den <= wgt_den + {{WGT_SUM_W - VL_BUDGET_W{1'b0}}, wgt_budget_car[wgt_car]};
          end
          if (wgt_sh_en_car[wgt_car] && wgt_act_en_car[wgt_car]
              && (wgt_weight_car[wgt_car] != {VL_WEIGHT_W{1'b0}})) begin
            wgt_kept_on <= 1'b1;
          end
          if (wgt_last_car) begin
            wgt_state <= WGT_SEED;
            wgt_car   <= {WGT_CAR_W{1'b0}};
          end else begin
            wgt_car <= wgt_car + 1'b1;
          end
        end

        // Kept weights that are all zero would leave the pulse a bare
        // impulse, so the kept carriers are then seeded from their budgets.
        WGT_SEED: begin
          if (wgt_last_step) begin
            if (!wgt_sh_en_car[wgt_car]) begin
              wgt_value[VL_FSC_VALUE_W*wgt_car+:VL_FSC_VALUE_W] <= {VL_FSC_VALUE_W{1'b0}};
            end else if (wgt_act_en_car[wgt_car] && wgt_kept_on) begin
              wgt_value[VL_FSC_VALUE_W*wgt_car+:VL_FSC_VALUE_W] <= {
                {VL_FSC_VALUE_W - VL_WEIGHT_W{1'b0}}, wgt_weight_car[wgt_car]
              };
            end else begin
              wgt_value[VL_FSC_VALUE_W*wgt_car+:VL_FSC_VALUE_W] <= {
                {VL_FSC_VALUE_W - VL_WEIGHT_W{1'b0}}, wgt_quotient
              };
            end
            if (wgt_last_car) begin
              wgt_state <= WGT_VSUM;
              wgt_car   <= {WGT_CAR_W{1'b0}};
              wgt_den   <= {WGT_SUM_W{1'b0}};
            end else begin
              wgt_car <= wgt_car + 1'b1;
            end
          end
        end

        // one product per carrier, then the last one drains
        WGT_SCALE: begin
          if (wgt_last_car) begin
            wgt_state <= WGT_VSUM;
            wgt_car   <= {WGT_CAR_W{1'b0}};
          end else begin
            wgt_car <= wgt_car + 1'b1;
          end
        end

        WGT_VSUM: begin
          if (!wgt_prod_valid_s1) begin
            wgt_den <= wgt_den + {{WGT_CAR_W{1'b0}}, wgt_value_car[wgt_car]};
            if (wgt_last_car) begin
              wgt_state <= WGT_NORM;
              wgt_car   <= {WGT_CAR_W{1'b0}};
            end else begin
              wgt_car <= wgt_car + 1'b1;
            end
          end
        end

        WGT_NORM: begin
          if (wgt_last_step) begin
            wgt_weight[VL_WEIGHT_W*wgt_car+:VL_WEIGHT_W] <= wgt_quotient;
            if (wgt_last_car) begin
              wgt_state <= WGT_IDLE;
              wgt_done  <= 1'b1;
            end else begin
              wgt_car <= wgt_car + 1'b1;
            end
          end
        end

        default: begin
          wgt_state <= WGT_IDLE;
        end
      endcase

      if (wgt_prod_valid_s1) begin
        wgt_value[VL_FSC_VALUE_W*wgt_prod_car_s1+:VL_FSC_VALUE_W] <= wgt_prod_value_s1;
      end
    end
  end

endmodule
