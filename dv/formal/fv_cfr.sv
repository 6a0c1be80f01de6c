// ============================================================================
// fv_cfr.sv : peak allocation and pulse generator proof harness
// ============================================================================
module fv_cfr (
    input logic        clk,
    input logic        rst_n,
    input logic        x_valid,
    input logic        x_tag,
    input logic [15:0] x_i,
    input logic [15:0] x_q,
    input logic [ 1:0] fsc_ctx_active,
    input logic [ 1:0] fsc_ctx_bank,
    input logic [31:0] fsc_ctx_thresh,
    input logic [ 7:0] fsc_ctx_window,
    input logic [17:0] r_in_i,
    input logic [17:0] r_in_q,
    input logic        fsc_pulse_wr_en,
    input logic        fsc_pulse_wr_bank,
    input logic [ 6:0] fsc_pulse_wr_addr,
    input logic [31:0] fsc_pulse_wr_data
);

  `include "vl_defs.vh"

  // ---------------------------------------------------------------------------
  // Reset at the first edge, none after
  // ---------------------------------------------------------------------------
  logic fv_started = 1'b0;
  logic fv_valid_prev = 1'b0;

  always_ff @(posedge clk) begin
    fv_started    <= 1'b1;
    fv_valid_prev <= rst_n;
  end

  always_comb begin
    if (!fv_started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // ---------------------------------------------------------------------------
  // One pass
  // ---------------------------------------------------------------------------
  logic        pk_start;
  logic [ 2:0] pk_gen;
  logic        pk_bank;
  logic [15:0] pk_exc_i;
  logic [15:0] pk_exc_q;
  logic        pk_qualified;
  logic        pk_unserved;
  logic [ 1:0] cpg_bank_busy;

  vl_pk u_pk (
      .clk           (clk),
      .rst_n         (rst_n),
      .x_valid       (x_valid),
      .x_tag         (x_tag),
      .x_i           (x_i),
      .x_q           (x_q),
      .fsc_ctx_active(fsc_ctx_active),
      .fsc_ctx_bank  (fsc_ctx_bank),
      .fsc_ctx_thresh(fsc_ctx_thresh),
      .fsc_ctx_window(fsc_ctx_window),
      .pk_start      (pk_start),
      .pk_gen        (pk_gen),
      .pk_bank       (pk_bank),
      .pk_exc_i      (pk_exc_i),
      .pk_exc_q      (pk_exc_q),
      .pk_qualified  (pk_qualified),
      .pk_unserved   (pk_unserved)
  );

  vl_cpg u_cpg (
      .clk              (clk),
      .rst_n            (rst_n),
      .x_valid          (x_valid),
      .x_tag            (x_tag),
      .x_i              (x_i),
      .x_q              (x_q),
      .r_in_i           (r_in_i),
      .r_in_q           (r_in_q),
      .pk_start         (pk_start),
      .pk_gen           (pk_gen),
      .pk_bank          (pk_bank),
      .pk_exc_i         (pk_exc_i),
      .pk_exc_q         (pk_exc_q),
      .fsc_pulse_wr_en  (fsc_pulse_wr_en),
      .fsc_pulse_wr_bank(fsc_pulse_wr_bank),
      .fsc_pulse_wr_addr(fsc_pulse_wr_addr),
      .fsc_pulse_wr_data(fsc_pulse_wr_data),
      .cpg_y_valid      (),
      .cpg_y_tag        (),
      .cpg_y_i          (),
      .cpg_y_q          (),
      .cpg_r_i          (),
      .cpg_r_q          (),
      .cpg_bank_busy    (cpg_bank_busy)
  );

  // The pulse writer waits until the pass shows the bank free.
  always_comb begin
    if (fsc_pulse_wr_en) assume (!cpg_bank_busy[fsc_pulse_wr_bank]);
  end

  // ---------------------------------------------------------------------------
  // Generator state
  // ---------------------------------------------------------------------------
  wire  [VL_NUM_GEN-1:0] fv_start = u_cpg.cpg_gen_start;
  wire  [VL_NUM_GEN-1:0] fv_run = u_cpg.cpg_gen_run;
  wire  [VL_NUM_GEN-1:0] fv_last = u_cpg.cpg_gen_last;
  wire  [VL_NUM_GEN-1:0] fv_bank = u_cpg.cpg_gen_bank;
  logic [VL_NUM_GEN-1:0] fv_kept_prev;
  logic [VL_NUM_GEN-1:0] fv_bank_prev;

  always_ff @(posedge clk) begin
    fv_kept_prev <= fv_run & ~fv_start;
    fv_bank_prev <= fv_bank;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
`ifdef FV_SERVED_ONCE
      if (pk_qualified) assert (pk_start != pk_unserved);
      if (pk_start || pk_unserved) assert (pk_qualified);
      if (pk_start) assert (pk_gen < 3'(VL_NUM_GEN));
`endif
      for (int g = 0; g < VL_NUM_GEN; g++) begin
`ifdef FV_START_FREE
        if (fv_start[g]) assert (!fv_run[g] || fv_last[g]);
`endif
`ifdef FV_PULSE_ONE_BANK
        if (fv_valid_prev && fv_kept_prev[g]) assert (fv_bank[g] == fv_bank_prev[g]);
        if (fv_run[g]) assert (cpg_bank_busy[fv_bank[g]]);
        if (fsc_pulse_wr_en && fv_run[g]) assert (fv_bank[g] != fsc_pulse_wr_bank);
`endif
      end
    end
  end

`ifdef FV_START_FREE
  // ---------------------------------------------------------------------------
  // Supporting invariants: the allocation count of a generator against the
  // start delay line and the tap position of the generator
  // ---------------------------------------------------------------------------
  localparam int FV_LINE = 6;

  for (genvar g = 0; g < VL_NUM_GEN; g++) begin : g_inv
    wire  [        7:0] fv_count = u_pk.g_gen[g].pk_busy_cnt;
    wire  [        6:0] fv_addr = u_cpg.gen_unit[g].cpg_addr;
    wire                fv_upper = u_cpg.gen_unit[g].cpg_upper;
    logic [FV_LINE-1:0] fv_in_line;

    always_comb begin
      for (int i = 0; i < FV_LINE; i++) begin
        fv_in_line[i] = u_cpg.cpg_start_valid[i] && (u_cpg.cpg_start_gen[i*3+:3] == 3'(g));
      end
    end

    // The count is loaded with 254 at the start and the pulse begins seven
    // cycles later, so at tap step s (address 127 down to 0 and up again)
    // the count is 247 - s. A new start may follow once the count is zero.
    always_comb begin
      if (rst_n) begin
        if (pk_start && pk_gen == 3'(g)) assert (fv_count == 8'd254);
        if (fv_count == 8'd254) assert (pk_start && pk_gen == 3'(g));
        for (int i = 0; i < FV_LINE; i++) begin
          if (fv_in_line[i]) assert (fv_count == 8'(253 - i));
          if (fv_count == 8'(253 - i)) assert (fv_in_line[i]);
        end
        assert (fv_count <= 8'd254);
        if (fv_count != 8'd0 && fv_count < 8'd248) assert (fv_run[g]);
        if (fv_run[g] && !fv_upper) assert (fv_count == 8'(fv_addr) + 8'd120);
        if (fv_run[g] && fv_upper && fv_addr < 7'd120) assert (fv_count == 8'd120 - 8'(fv_addr));
        if (fv_run[g] && fv_upper && fv_addr >= 7'd120)
          assert (fv_count == 8'd0 || 9'(fv_count) + 9'(fv_addr) >= 9'd375);
      end
    end
  end
`endif

endmodule
