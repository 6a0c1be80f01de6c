// ============================================================================
// vl_nwt_solve_seq.v : solver phase sequencer and element issue
// ============================================================================
module vl_nwt_solve_seq #(
    parameter integer NUM_COLS  = 28,
    parameter integer INDEX_W   = 5,
    parameter integer ADDR_W    = 9,
    parameter integer ACC_GAP   = 9,
    parameter integer CHAIN_GAP = 26
) (
    input wire clk,
    input wire rst_n,

    // control
    input  wire solve_start,
    input  wire solve_failed,
    input  wire solve_pipe_empty,
    output reg  solve_finish,

    // element issue
    output reg               solve_valid_s0,
    output reg [INDEX_W-1:0] solve_index_s0,
    output reg [INDEX_W-1:0] solve_vector_s0,
    output reg [ ADDR_W-1:0] solve_addr_s0,
    output reg               solve_conj_s0,
    output reg               solve_sub_s0,
    output reg               solve_copy_s0,
    output reg               solve_lambda_s0,
    output reg               solve_final_s0,
    output reg               solve_fetch_s0,

    // X operand source
    output wire solve_x_mat,
    output wire solve_x_int,
    output wire solve_x_grad,
    output wire solve_x_acc,
    output wire solve_x_rhs,
    output wire solve_x_sol,
    output wire solve_x_scale,

    // Y operand source
    output wire solve_y_sol,
    output wire solve_y_aux,
    output wire solve_y_scale,
    output wire solve_y_pivot,
    output wire solve_y_inverse,
    output wire solve_y_one,
    output wire solve_y_recip,

    // base source
    output wire solve_b_acc,

    // destination
    output wire solve_w_scale,
    output wire solve_w_mat,
    output wire solve_w_rhs,
    output wire solve_w_aux,
    output wire solve_w_acc,

    // side paths
    output wire solve_side_root,
    output wire solve_side_pivot,
    output wire solve_side_out
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam integer SQ_IDX_W = INDEX_W;
  localparam integer SQ_AW = ADDR_W;
  localparam integer SQ_STRIDE_W = SQ_AW + 1;
  localparam integer SQ_GAP_W = $clog2(CHAIN_GAP + 1);
  localparam integer SQ_TRI = NUM_COLS * (NUM_COLS + 1) / 2;

  localparam integer SQ_LAST_INT = NUM_COLS - 1;
  localparam integer SQ_LAST_FWD_INT = NUM_COLS - 2;
  localparam integer SQ_BACK_BASE_INT = SQ_TRI - 3;
  localparam integer SQ_TWO_INT = 2;

  localparam [SQ_IDX_W-1:0] SQ_ZERO_IDX = 0;
  localparam [SQ_IDX_W-1:0] SQ_ONE_IDX = 1;
  localparam [SQ_IDX_W-1:0] SQ_LAST = SQ_LAST_INT[SQ_IDX_W-1:0];
  localparam [SQ_IDX_W-1:0] SQ_LAST_FWD = SQ_LAST_FWD_INT[SQ_IDX_W-1:0];
  localparam [SQ_AW-1:0] SQ_ZERO_ADDR = 0;
  localparam [SQ_AW-1:0] SQ_ONE_ADDR = 1;
  localparam [SQ_AW-1:0] SQ_COLS_ADDR = NUM_COLS[SQ_AW-1:0];
  localparam [SQ_AW-1:0] SQ_TWO_ADDR = SQ_TWO_INT[SQ_AW-1:0];
  localparam [SQ_AW-1:0] SQ_COLS_TWO_ADDR = SQ_COLS_ADDR + SQ_TWO_ADDR;
  localparam [SQ_AW-1:0] SQ_BACK_BASE = SQ_BACK_BASE_INT[SQ_AW-1:0];
  localparam [SQ_STRIDE_W-1:0] SQ_STEP_ONE = 1;
  localparam [SQ_STRIDE_W-1:0] SQ_STEP_ROW = NUM_COLS[SQ_STRIDE_W-1:0];
  localparam [SQ_STRIDE_W-1:0] SQ_STEP_COLUMN = SQ_LAST_INT[SQ_STRIDE_W-1:0];

  // ---------------------------------------------------------------------------
  // Pass spacing, first element to first element
  // ---------------------------------------------------------------------------
  // A gap is held less its two cycles of lead, so the pass end is a single
  // compare against the cycle count.
  localparam integer SQ_GAP_LEAD = 2;
  localparam integer SQ_DUE_ACC = (ACC_GAP > SQ_GAP_LEAD) ? ACC_GAP - SQ_GAP_LEAD : 0;
  localparam integer SQ_DUE_CHAIN = (CHAIN_GAP > SQ_GAP_LEAD) ? CHAIN_GAP - SQ_GAP_LEAD : 0;
  localparam [SQ_GAP_W-1:0] SQ_GAP_NONE = 0;
  localparam [SQ_GAP_W-1:0] SQ_GAP_ACC = SQ_DUE_ACC[SQ_GAP_W-1:0];
  localparam [SQ_GAP_W-1:0] SQ_GAP_CHAIN = SQ_DUE_CHAIN[SQ_GAP_W-1:0];

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  localparam integer SQ_PH_W = 5;
  localparam [SQ_PH_W-1:0] PH_IDLE = 5'd0;
  localparam [SQ_PH_W-1:0] PH_SCAN = 5'd1;  // Gram diagonal and its maximum
  localparam [SQ_PH_W-1:0] PH_ROOT = 5'd2;  // D = rsqrt(diagonal) or zero
  localparam [SQ_PH_W-1:0] PH_FORM = 5'd3;  // S = D R D + lambda I
  localparam [SQ_PH_W-1:0] PH_GRAD = 5'd4;  // h = D g
  localparam [SQ_PH_W-1:0] PH_COLUMN = 5'd5;  // y[k] = conj(U[k][j]) Dg[k]
  localparam [SQ_PH_W-1:0] PH_UPDATE = 5'd6;  // row j of S less the earlier rows
  localparam [SQ_PH_W-1:0] PH_PIVOT = 5'd7;  // Dg[j] and its reciprocal
  localparam [SQ_PH_W-1:0] PH_ROW = 5'd8;  // U[j][i] = acc[i] / Dg[j]
  localparam [SQ_PH_W-1:0] PH_LOAD = 5'd9;  // acc = h
  localparam [SQ_PH_W-1:0] PH_FORWARD = 5'd10;  // L w = acc
  localparam [SQ_PH_W-1:0] PH_DIAG = 5'd11;  // v = w / Dg
  localparam [SQ_PH_W-1:0] PH_BACK = 5'd12;  // L^H z = v
  localparam [SQ_PH_W-1:0] PH_STEP = 5'd13;  // acc = D acc
  localparam [SQ_PH_W-1:0] PH_OUTPUT = 5'd14;

  localparam integer SQ_ST_W = 3;
  localparam [SQ_ST_W-1:0] ST_IDLE = 3'd0;
  localparam [SQ_ST_W-1:0] ST_SETUP = 3'd1;
  localparam [SQ_ST_W-1:0] ST_RUN = 3'd2;
  localparam [SQ_ST_W-1:0] ST_PAD = 3'd3;
  localparam [SQ_ST_W-1:0] ST_DRAIN = 3'd4;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  reg  [    SQ_PH_W-1:0] sq_phase;
  reg  [    SQ_ST_W-1:0] sq_state;
  reg  [   SQ_IDX_W-1:0] sq_row;
  reg  [   SQ_IDX_W-1:0] sq_pass;
  reg  [      SQ_AW-1:0] sq_row_base;
  reg  [      SQ_AW-1:0] sq_pass_base;
  reg  [      SQ_AW-1:0] sq_col_addr;
  reg  [SQ_STRIDE_W-1:0] sq_col_step;

  reg  [   SQ_IDX_W-1:0] sq_elem;
  reg  [   SQ_IDX_W-1:0] sq_elem_last;
  reg                    sq_down;
  reg  [      SQ_AW-1:0] sq_addr;
  reg  [SQ_STRIDE_W-1:0] sq_stride;
  reg                    sq_shrink;
  reg                    sq_first;
  reg  [   SQ_GAP_W-1:0] sq_gap;
  reg  [   SQ_GAP_W-1:0] sq_cycles;

  wire [      SQ_AW-1:0] sq_row_addr = {{(SQ_AW - SQ_IDX_W) {1'b0}}, sq_row};
  wire [      SQ_AW-1:0] sq_pass_addr = {{(SQ_AW - SQ_IDX_W) {1'b0}}, sq_pass};

  // ---------------------------------------------------------------------------
  // Phase decode
  // ---------------------------------------------------------------------------
  wire                   sq_in_scan = (sq_phase == PH_SCAN);
  wire                   sq_in_form = (sq_phase == PH_FORM);
  wire                   sq_in_grad = (sq_phase == PH_GRAD);
  wire                   sq_in_column = (sq_phase == PH_COLUMN);
  wire                   sq_in_update = (sq_phase == PH_UPDATE);
  wire                   sq_in_row = (sq_phase == PH_ROW);
  wire                   sq_in_load = (sq_phase == PH_LOAD);
  wire                   sq_in_forward = (sq_phase == PH_FORWARD);
  wire                   sq_in_diag = (sq_phase == PH_DIAG);
  wire                   sq_in_back = (sq_phase == PH_BACK);
  wire                   sq_in_step = (sq_phase == PH_STEP);
  wire                   sq_in_subst = sq_in_forward | sq_in_back;

  assign solve_x_mat = sq_in_column | sq_in_update | sq_in_subst;
  assign solve_x_int = sq_in_scan | sq_in_form | sq_in_grad;
  assign solve_x_grad = sq_in_grad;
  assign solve_x_acc = sq_in_row | sq_in_step;
  assign solve_x_rhs = sq_in_load;
  assign solve_x_sol = sq_in_diag;
  assign solve_x_scale = sq_in_form;

  assign solve_y_sol = sq_in_subst;
  assign solve_y_aux = sq_in_update;
  assign solve_y_scale = sq_in_grad | sq_in_step;
  assign solve_y_pivot = sq_in_column;
  assign solve_y_inverse = sq_in_diag;
  assign solve_y_one = sq_in_scan | sq_in_form | sq_in_load;

  assign solve_y_recip = sq_in_row;

  assign solve_b_acc = sq_in_update | sq_in_subst;


  assign solve_w_scale = sq_in_scan;
  assign solve_w_mat = sq_in_form | sq_in_row;
  assign solve_w_rhs = sq_in_grad;
  assign solve_w_aux = sq_in_column;
  assign solve_w_acc = sq_in_update | sq_in_load | sq_in_subst | sq_in_diag | sq_in_step;


  assign solve_side_root = (sq_phase == PH_ROOT);
  assign solve_side_pivot = (sq_phase == PH_PIVOT);
  assign solve_side_out = (sq_phase == PH_OUTPUT);

  // ---------------------------------------------------------------------------
  // Pass setup
  // ---------------------------------------------------------------------------
  reg [   SQ_IDX_W-1:0] sq_set_elem;
  reg [   SQ_IDX_W-1:0] sq_set_last;
  reg                   sq_set_down;
  reg [      SQ_AW-1:0] sq_set_addr;
  reg [SQ_STRIDE_W-1:0] sq_set_stride;
  reg                   sq_set_shrink;
  reg [   SQ_GAP_W-1:0] sq_set_gap;

  always @* begin
    sq_set_elem   = SQ_ZERO_IDX;
    sq_set_last   = SQ_LAST;
    sq_set_down   = 1'b0;
    sq_set_addr   = SQ_ZERO_ADDR;
    sq_set_stride = SQ_STEP_ONE;
    sq_set_shrink = 1'b0;
    sq_set_gap    = SQ_GAP_NONE;
    case (sq_phase)
      PH_SCAN: begin
        sq_set_stride = SQ_STEP_ROW;
        sq_set_shrink = 1'b1;
      end
      PH_FORM: begin
        sq_set_elem = sq_pass;
        sq_set_addr = sq_row_base;
      end
      PH_COLUMN: begin
        sq_set_last   = sq_row - SQ_ONE_IDX;
        sq_set_addr   = sq_row_addr;
        sq_set_stride = SQ_STEP_COLUMN;
        sq_set_shrink = 1'b1;
      end
      PH_UPDATE: begin
        sq_set_elem = sq_row;
        sq_set_addr = (sq_pass == SQ_ZERO_IDX) ? sq_row_base : sq_col_addr;
        sq_set_gap  = SQ_GAP_ACC;
      end
      PH_PIVOT: begin
        sq_set_elem = sq_row;
        sq_set_last = sq_row;
      end
      PH_ROW: begin
        sq_set_elem = sq_row;
        sq_set_addr = sq_row_base;
      end
      PH_FORWARD: begin
        sq_set_elem = sq_pass + SQ_ONE_IDX;
        sq_set_addr = sq_pass_base + SQ_ONE_ADDR;
        sq_set_gap  = SQ_GAP_CHAIN;
      end
      PH_BACK: begin
        sq_set_elem   = sq_pass - SQ_ONE_IDX;
        sq_set_last   = SQ_ZERO_IDX;
        sq_set_down   = 1'b1;
        sq_set_addr   = sq_pass_base + SQ_ONE_ADDR;
        sq_set_stride = {{(SQ_STRIDE_W - SQ_IDX_W) {1'b0}}, sq_pass} - SQ_STEP_ROW - SQ_STEP_ONE;
        sq_set_shrink = 1'b1;
        sq_set_gap    = SQ_GAP_CHAIN;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Element step and pass end
  // ---------------------------------------------------------------------------
  wire [   SQ_IDX_W-1:0] sq_elem_next;
  wire [SQ_STRIDE_W-1:0] sq_stride_next;
  wire                   sq_elem_end;
  wire                   sq_gap_ok;
  wire                   sq_pass_end;
  reg                    sq_phase_more;

  assign sq_elem_next = sq_down ? sq_elem - SQ_ONE_IDX : sq_elem + SQ_ONE_IDX;
  assign sq_stride_next = sq_shrink ? sq_stride - SQ_STEP_ONE : sq_stride;
  assign sq_elem_end = (sq_elem == sq_elem_last);
  assign sq_gap_ok = (sq_cycles >= sq_gap);
  assign sq_pass_end = sq_gap_ok && (((sq_state == ST_RUN) && sq_elem_end) || (sq_state == ST_PAD));

  always @* begin
    case (sq_phase)
      PH_FORM:    sq_phase_more = (sq_pass != SQ_LAST);
      PH_UPDATE:  sq_phase_more = (sq_pass != sq_row);
      PH_FORWARD: sq_phase_more = (sq_pass != SQ_LAST_FWD);
      PH_BACK:    sq_phase_more = (sq_pass != SQ_ONE_IDX);
      default:    sq_phase_more = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Element issue
  // ---------------------------------------------------------------------------
  wire sq_scalar_pass = sq_in_update | sq_in_subst;
  wire sq_pass_zero = (sq_pass == SQ_ZERO_IDX);

  // Row scale D[p] of a row of S is read in the bubble that pass setup
  // leaves ahead of the first element.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_valid_s0  <= 1'b0;
      solve_index_s0  <= {SQ_IDX_W{1'b0}};
      solve_vector_s0 <= {SQ_IDX_W{1'b0}};
      solve_addr_s0   <= {SQ_AW{1'b0}};
      solve_conj_s0   <= 1'b0;
      solve_sub_s0    <= 1'b0;
      solve_copy_s0   <= 1'b0;
      solve_lambda_s0 <= 1'b0;
      solve_final_s0  <= 1'b0;
      solve_fetch_s0  <= 1'b0;
    end else begin
      solve_valid_s0 <= (sq_state == ST_RUN);
      solve_fetch_s0 <= (sq_state == ST_SETUP) & sq_in_form;
      solve_index_s0 <= (sq_state == ST_SETUP) ? sq_pass : sq_elem;
      solve_vector_s0 <= !sq_scalar_pass ? sq_elem :
                         !sq_in_update ? sq_pass :
                         sq_pass_zero ? SQ_ZERO_IDX : sq_pass - SQ_ONE_IDX;
      solve_addr_s0 <= sq_addr;
      solve_conj_s0 <= sq_in_column | sq_in_forward;
      solve_sub_s0 <= (sq_in_update & !sq_pass_zero) | sq_in_subst;
      solve_copy_s0 <= sq_in_update & sq_pass_zero;
      solve_lambda_s0 <= sq_in_form & sq_first;
      solve_final_s0  <= ((sq_in_load | sq_in_subst) & sq_first) |
          (sq_in_diag & sq_elem_end);
    end
  end

  // ---------------------------------------------------------------------------
  // Distances from the pass and row to the last column
  // ---------------------------------------------------------------------------
  // They follow their index one cycle late. An index is written only at a
  // pass end or in the drain and read at the next one, at least two cycles
  // on, so the base updates below each take a single add.
  reg [SQ_AW-1:0] sq_pass_rest;
  reg [SQ_AW-1:0] sq_pass_back;
  reg [SQ_AW-1:0] sq_row_rest;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_pass_rest <= SQ_COLS_ADDR;
      sq_pass_back <= SQ_COLS_TWO_ADDR;
      sq_row_rest  <= SQ_COLS_ADDR;
    end else begin
      sq_pass_rest <= SQ_COLS_ADDR - sq_pass_addr;
      sq_pass_back <= SQ_COLS_TWO_ADDR - sq_pass_addr;
      sq_row_rest  <= SQ_COLS_ADDR - sq_row_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase and pass control
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_phase     <= PH_IDLE;
      sq_state     <= ST_IDLE;
      sq_row       <= {SQ_IDX_W{1'b0}};
      sq_pass      <= {SQ_IDX_W{1'b0}};
      sq_row_base  <= {SQ_AW{1'b0}};
      sq_pass_base <= {SQ_AW{1'b0}};
      sq_col_addr  <= {SQ_AW{1'b0}};
      sq_col_step  <= {SQ_STRIDE_W{1'b0}};
      sq_elem      <= {SQ_IDX_W{1'b0}};
      sq_elem_last <= {SQ_IDX_W{1'b0}};
      sq_down      <= 1'b0;
      sq_addr      <= {SQ_AW{1'b0}};
      sq_stride    <= {SQ_STRIDE_W{1'b0}};
      sq_shrink    <= 1'b0;
      sq_first     <= 1'b0;
      sq_gap       <= {SQ_GAP_W{1'b0}};
      sq_cycles    <= {SQ_GAP_W{1'b0}};
      solve_finish <= 1'b0;
    end else begin
      solve_finish <= 1'b0;

      case (sq_state)
        ST_IDLE: begin
          if (solve_start) begin
            sq_phase <= PH_SCAN;
            sq_row   <= {SQ_IDX_W{1'b0}};
            sq_state  <= ST_SETUP;
          end
        end

        ST_SETUP: begin
          sq_elem      <= sq_set_elem;
          sq_elem_last <= sq_set_last;
          sq_down      <= sq_set_down;
          sq_addr      <= sq_set_addr;
          sq_stride    <= sq_set_stride;
          sq_shrink    <= sq_set_shrink;
          sq_gap       <= sq_set_gap;
          sq_first     <= 1'b1;
          sq_cycles    <= {SQ_GAP_W{1'b0}};
          sq_state     <= ST_RUN;
        end

        ST_RUN, ST_PAD: begin
          if (sq_state == ST_RUN) begin
            sq_elem   <= sq_elem_next;
            sq_addr   <= sq_addr + sq_stride[SQ_AW-1:0];
            sq_stride <= sq_stride_next;
            sq_first  <= 1'b0;
            if (sq_elem_end && !sq_gap_ok) begin
              sq_state <= ST_PAD;
            end
          end
          if (!sq_gap_ok) begin
            sq_cycles <= sq_cycles + 1'b1;
          end
          if (sq_pass_end) begin
            sq_state <= sq_phase_more ? ST_SETUP : ST_DRAIN;
            case (sq_phase)
              PH_FORM: begin
                sq_row_base <= sq_row_base + sq_pass_rest;
                sq_pass     <= sq_pass + SQ_ONE_IDX;
              end
              PH_UPDATE: begin
                if (!sq_pass_zero) begin
                  sq_col_addr <= sq_col_addr + sq_col_step[SQ_AW-1:0];
                  sq_col_step <= sq_col_step - SQ_STEP_ONE;
                end
                sq_pass <= sq_pass + SQ_ONE_IDX;
              end
              PH_FORWARD: begin
                sq_pass_base <= sq_pass_base + sq_pass_rest;
                sq_pass      <= sq_pass + SQ_ONE_IDX;
              end
              PH_BACK: begin
                sq_pass_base <= sq_pass_base - sq_pass_back;
                sq_pass      <= sq_pass - SQ_ONE_IDX;
              end
              default: ;
            endcase
          end
        end

        ST_DRAIN: begin
          if (solve_pipe_empty) begin
            sq_state <= ST_SETUP;
            sq_pass  <= {SQ_IDX_W{1'b0}};
            if (solve_failed || (sq_phase == PH_OUTPUT)) begin
              sq_phase     <= PH_IDLE;
              sq_state     <= ST_IDLE;
              solve_finish <= 1'b1;
            end else begin
              case (sq_phase)
                PH_SCAN:    sq_phase <= PH_ROOT;
                PH_ROOT: begin
                  sq_phase    <= PH_FORM;
                  sq_row_base <= {SQ_AW{1'b0}};
                end
                PH_FORM: begin
                  sq_phase    <= PH_GRAD;
                  sq_row_base <= {SQ_AW{1'b0}};
                end
                PH_GRAD, PH_COLUMN: begin
                  sq_phase    <= PH_UPDATE;
                  sq_col_addr <= sq_row_addr;
                  sq_col_step <= SQ_STEP_COLUMN;
                end
                PH_UPDATE:  sq_phase <= PH_PIVOT;
                PH_PIVOT:   sq_phase <= PH_ROW;
                PH_ROW: begin
                  if (sq_row == SQ_LAST) begin
                    sq_phase <= PH_LOAD;
                  end else begin
                    sq_phase    <= PH_COLUMN;
                    sq_row      <= sq_row + SQ_ONE_IDX;
                    sq_row_base <= sq_row_base + sq_row_rest;
                  end
                end
                PH_LOAD: begin
                  sq_phase     <= PH_FORWARD;
                  sq_pass_base <= {SQ_AW{1'b0}};
                end
                PH_FORWARD: sq_phase <= PH_DIAG;
                PH_DIAG: begin
                  sq_phase     <= PH_BACK;
                  sq_pass      <= SQ_LAST;
                  sq_pass_base <= SQ_BACK_BASE;
                end
                PH_BACK:    sq_phase <= PH_STEP;
                PH_STEP:    sq_phase <= PH_OUTPUT;
                default:    sq_phase <= PH_IDLE;
              endcase
            end
          end
        end

        default: sq_state <= ST_IDLE;
      endcase
    end
  end

endmodule
