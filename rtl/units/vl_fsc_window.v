// ============================================================================
// vl_fsc_window.v : frame sums of the last four updates
// ============================================================================
module vl_fsc_window #(
    parameter integer NUM_CARRIERS = 8
) (
    input wire clk,
    input wire rst_n,

    // sums of the frame being evaluated
    input wire [NUM_CARRIERS*48-1:0] meas_acc_x,
    input wire [NUM_CARRIERS*48-1:0] meas_acc_r,

    // evaluation results, one slot per record parity
    input wire                    win_capture,
    input wire                    win_capture_slot,
    input wire [NUM_CARRIERS-1:0] win_live,

    // update decided on the frame held in a slot
    input wire win_push,
    input wire win_push_slot,

    // (sums + three pushed frames) / 4
    output wire [NUM_CARRIERS*48-1:0] win_acc_x,
    output wire [NUM_CARRIERS*48-1:0] win_acc_r
);

  `include "vl_defs.vh"

  localparam integer WIN_ACC_W = VL_FSC_ACC_W;
  localparam integer WIN_LO_W = 25;
  localparam integer WIN_HI_W = WIN_ACC_W - WIN_LO_W;
  localparam integer WIN_SUM_W = WIN_ACC_W + 2;
  localparam integer WIN_SUM_HI_W = WIN_SUM_W - WIN_LO_W;

  // ---------------------------------------------------------------------------
  // One lane per carrier and sum
  // ---------------------------------------------------------------------------
  // Every add is split at bit 25 and runs every cycle, so a sum settles four
  // cycles after a push and two after meas_done. The evaluation reads the
  // window long after both.
  genvar lane;
  generate
    for (lane = 0; lane < 2 * NUM_CARRIERS; lane = lane + 1) begin : g_lane
      localparam integer CARRIER = lane % NUM_CARRIERS;

      wire [WIN_ACC_W-1:0] acc = (lane < NUM_CARRIERS) ?
          meas_acc_x[CARRIER*WIN_ACC_W+:WIN_ACC_W] : meas_acc_r[CARRIER*WIN_ACC_W+:WIN_ACC_W];

      reg [WIN_ACC_W-1:0] slot[0:1];
      reg [WIN_ACC_W-1:0] hist_1;
      reg [WIN_ACC_W-1:0] hist_2;
      reg [WIN_ACC_W-1:0] hist_3;

      // slots and history
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot[0] <= {WIN_ACC_W{1'b0}};
          slot[1] <= {WIN_ACC_W{1'b0}};
          hist_1  <= {WIN_ACC_W{1'b0}};
          hist_2  <= {WIN_ACC_W{1'b0}};
          hist_3  <= {WIN_ACC_W{1'b0}};
        end else begin
          if (win_capture) begin
            slot[win_capture_slot] <= win_live[CARRIER] ? acc : {WIN_ACC_W{1'b0}};
          end
          if (win_push) begin
            hist_1 <= slot[win_push_slot];
            hist_2 <= hist_1;
            hist_3 <= hist_2;
          end
        end
      end

      // pair = hist_1 + hist_2
      reg [WIN_LO_W:0] pair_lo_s1;
      reg [WIN_HI_W-1:0] pair_a_hi_s1;
      reg [WIN_HI_W-1:0] pair_b_hi_s1;
      reg [WIN_ACC_W-1:0] pair_c_s1;
      reg [WIN_ACC_W:0] pair_s2;
      reg [WIN_ACC_W-1:0] pair_c_s2;

      always @(posedge clk) begin
        pair_lo_s1 <= {1'b0, hist_1[WIN_LO_W-1:0]} + {1'b0, hist_2[WIN_LO_W-1:0]};
        pair_a_hi_s1 <= hist_1[WIN_ACC_W-1:WIN_LO_W];
        pair_b_hi_s1 <= hist_2[WIN_ACC_W-1:WIN_LO_W];
        pair_c_s1 <= hist_3;
        pair_s2 <= {
          {1'b0, pair_a_hi_s1} + {1'b0, pair_b_hi_s1} + {{WIN_HI_W{1'b0}}, pair_lo_s1[WIN_LO_W]},
          pair_lo_s1[WIN_LO_W-1:0]
        };
        pair_c_s2 <= pair_c_s1;
      end

      // history = pair + hist_3
      reg [WIN_LO_W:0] hist_lo_s3;
      reg [WIN_ACC_W-WIN_LO_W:0] hist_a_hi_s3;
      reg [WIN_HI_W-1:0] hist_b_hi_s3;
      reg [WIN_SUM_W-1:0] hist_sum;

      always @(posedge clk) begin
        hist_lo_s3 <= {1'b0, pair_s2[WIN_LO_W-1:0]} + {1'b0, pair_c_s2[WIN_LO_W-1:0]};
        hist_a_hi_s3 <= pair_s2[WIN_ACC_W:WIN_LO_W];
        hist_b_hi_s3 <= pair_c_s2[WIN_ACC_W-1:WIN_LO_W];
        hist_sum <= {
          {1'b0, hist_a_hi_s3} + {2'b00, hist_b_hi_s3} + {{(WIN_HI_W + 1) {1'b0}}, hist_lo_s3[WIN_LO_W]},
          hist_lo_s3[WIN_LO_W-1:0]
        };
      end

      // window = (acc + history) / 4, truncated
      reg [WIN_LO_W:0] sum_lo_s1;
      reg [WIN_HI_W-1:0] sum_a_hi_s1;
      reg [WIN_SUM_HI_W-1:0] sum_b_hi_s1;
      reg [WIN_ACC_W-1:0] sum_s2;

      always @(posedge clk) begin
        sum_lo_s1 <= {1'b0, acc[WIN_LO_W-1:0]} + {1'b0, hist_sum[WIN_LO_W-1:0]};
        sum_a_hi_s1 <= acc[WIN_ACC_W-1:WIN_LO_W];
        sum_b_hi_s1 <= hist_sum[WIN_SUM_W-1:WIN_LO_W];
        sum_s2 <= {
          {{(WIN_SUM_HI_W - WIN_HI_W) {1'b0}}, sum_a_hi_s1} + sum_b_hi_s1 +
              {{(WIN_SUM_HI_W - 1) {1'b0}}, sum_lo_s1[WIN_LO_W]},
          sum_lo_s1[WIN_LO_W-1:2]
        };
      end

      if (lane < NUM_CARRIERS) begin : g_x
        assign win_acc_x[CARRIER*WIN_ACC_W+:WIN_ACC_W] = sum_s2;
      end else begin : g_r
        assign win_acc_r[CARRIER*WIN_ACC_W+:WIN_ACC_W] = sum_s2;
      end
    end
  endgenerate

endmodule
