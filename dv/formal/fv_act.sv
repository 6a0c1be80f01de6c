// ============================================================================
// fv_act.sv : actuator coefficient bank proof harness
// ============================================================================
module fv_act (
    input logic        clk,
    input logic        rst_n,
    input logic        u_valid,
    input logic [15:0] u_i,
    input logic [15:0] u_q,
    input logic        seq_coef_bank,
    input logic        reg_dpd_bypass,
    input logic        reg_lim_en,
    input logic [15:0] reg_lim_level,
    input logic        coef_wr_en,
    input logic        coef_wr_bank,
    input logic [ 6:0] coef_wr_index,
    input logic [31:0] coef_wr_data,
    input logic        coef_rd_bank,
    input logic [ 6:0] coef_rd_index,
    input logic        nwt_coef_rd_bank,
    input logic [ 6:0] nwt_coef_rd_index
);

  localparam int DPD_ORDER = 3;
  localparam int DPD_MEMORY = 1;
  localparam int FV_BANK_W = DPD_ORDER * DPD_MEMORY * 32;
  localparam int FV_SAMPLE_TO_SET = 19;

  // ---------------------------------------------------------------------------
  // Reset at the first edge, none after
  // ---------------------------------------------------------------------------
  logic fv_started = 1'b0;

  always_ff @(posedge clk) fv_started <= 1'b1;

  always_comb begin
    if (!fv_started)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Writes name a bank other than the one the sequencer selects, as the
  // sequencer grants them.
  always_comb begin
    if (coef_wr_en) assume (coef_wr_bank != seq_coef_bank);
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  vl_act #(
      .DPD_ORDER (DPD_ORDER),
      .DPD_MEMORY(DPD_MEMORY)
  ) u_act (
      .clk              (clk),
      .rst_n            (rst_n),
      .u_valid          (u_valid),
      .u_i              (u_i),
      .u_q              (u_q),
      .seq_coef_bank    (seq_coef_bank),
      .reg_dpd_bypass   (reg_dpd_bypass),
      .reg_lim_en       (reg_lim_en),
      .reg_lim_level    (reg_lim_level),
      .coef_wr_en       (coef_wr_en),
      .coef_wr_bank     (coef_wr_bank),
      .coef_wr_index    (coef_wr_index),
      .coef_wr_data     (coef_wr_data),
      .coef_rd_bank     (coef_rd_bank),
      .coef_rd_index    (coef_rd_index),
      .act_coef_rd_data (),
      .nwt_coef_rd_bank (nwt_coef_rd_bank),
      .nwt_coef_rd_index(nwt_coef_rd_index),
      .act_nwt_rd_data  (),
      .act_y_valid      (),
      .act_y_i          (),
      .act_y_q          (),
      .act_lim_clip     ()
  );

  // ---------------------------------------------------------------------------
  // Bank history, entry n sampled n + 1 edges ago
  // ---------------------------------------------------------------------------
  logic [FV_SAMPLE_TO_SET-1:0] fv_bank_hist;
  logic [  FV_SAMPLE_TO_SET:0] fv_cycles;
  logic [       FV_BANK_W-1:0] fv_set_prev;

  always_ff @(posedge clk) begin
    fv_bank_hist <= {fv_bank_hist[FV_SAMPLE_TO_SET-2:0], seq_coef_bank};
    fv_set_prev  <= u_act.act_bank_s35 ? u_act.act_coef_bank1 : u_act.act_coef_bank0;
    if (!rst_n) fv_cycles <= '0;
    else if (fv_cycles != '1) fv_cycles <= fv_cycles + 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && fv_cycles != '0) begin
`ifdef FV_ONE_BANK
      // the set of a slot is one whole bank, the one sampled for that slot
      assert (u_act.act_coef_s36 == fv_set_prev);
      if (fv_cycles > FV_SAMPLE_TO_SET - 1)
        assert (u_act.act_bank_s35 == fv_bank_hist[FV_SAMPLE_TO_SET-2]);
`endif
`ifdef FV_WRITE_IDLE_BANK
      if (u_act.act_wr_land_valid) assert (u_act.act_wr_land_bank != u_act.act_bank_s35);
`endif
    end
  end

endmodule
