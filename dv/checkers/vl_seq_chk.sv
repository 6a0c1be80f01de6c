// ============================================================================
// vl_seq_chk.sv : bound assertions for frames, banks, status and counters
// ============================================================================
module vl_seq_chk (
    input logic             clk,
    input logic             rst_n,
    input logic [      4:0] reg_frame_log2,
    input logic             reg_adapt_en,
    input logic             reg_cmd_commit,
    input logic             reg_cmd_swap,
    input logic [     13:0] reg_status_clr,
    input logic [     13:0] reg_cnt_clr,
    input logic [     13:0] reg_irq_en,
    input logic             reg_coef_wr_en,
    input logic             reg_coef_wr_bank,
    input logic             seq_frame_start,
    input logic             seq_synth_req,
    input logic             seq_commit_apply,
    input logic             seq_commit_pending,
    input logic             seq_coef_bank,
    input logic             seq_coef_committed,
    input logic [      1:0] seq_host_loaded,
    input logic             seq_swap_ok,
    input logic [      1:0] seq_coef_wr_ok,
    input logic [     13:0] seq_status,
    input logic [14*32-1:0] seq_cnt,
    input logic             seq_irq,
    input logic [     13:0] seq_status_set,
    input logic [     19:0] seq_frame_cnt
);

  `include "vl_defs.vh"
  `include "vl_regmap.vh"

  localparam int CHK_COUNT_W = VL_CNT_W - 1;

  // ---------------------------------------------------------------------------
  // Reference slot number
  // ---------------------------------------------------------------------------
  logic                      chk_out_of_reset;
  logic [VL_FRAME_CNT_W-1:0] chk_slot;
  logic [  VL_FRAME_CNT_W:0] chk_next_slot;
  logic [  VL_FRAME_CNT_W:0] chk_frame_len;

  // Slot numbering starts one edge after reset ends, with the input ready.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_out_of_reset <= 1'b0;
      chk_slot         <= '0;
    end else begin
      chk_out_of_reset <= 1'b1;
      if (chk_out_of_reset) chk_slot <= chk_slot + 1'b1;
    end
  end

  assign chk_next_slot = {1'b0, chk_slot} + 1'b1;
  assign chk_frame_len = 1 << reg_frame_log2;

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic                     chk_commit_prev;
  logic                     chk_bank_prev;
  logic                     chk_committed_prev;
  logic                     chk_wr_bank_prev;
  logic [VL_NUM_STATUS-1:0] chk_irq_en_prev;

  always_ff @(posedge clk) begin
    chk_commit_prev    <= reg_cmd_commit;
    chk_bank_prev      <= seq_coef_bank;
    chk_committed_prev <= seq_coef_committed;
    chk_wr_bank_prev   <= reg_coef_wr_bank;
    chk_irq_en_prev    <= reg_irq_en;
  end

  // ---------------------------------------------------------------------------
  // Frames and commit
  // ---------------------------------------------------------------------------
  a_frame_count :
  assert property (@(posedge clk) disable iff (!rst_n) seq_frame_cnt == chk_slot)
  else $error("frame counter differs from the slot number");

  a_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_frame_start == (chk_out_of_reset && (chk_next_slot % chk_frame_len) == 0))
  else $error("frame start not in the cycle before a multiple of the frame length");

  a_apply_at_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_commit_apply |-> seq_frame_start && seq_commit_pending)
  else $error("commit applied outside a frame start or without a pending commit");

  a_apply_ends_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_commit_apply |=> !seq_commit_pending && seq_status[VL_ST_COMMIT_DONE])
  else $error("commit still pending, or COMMIT_DONE clear, after the apply");

  a_commit_starts_synthesis :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_cmd_commit |=> seq_synth_req && seq_commit_pending)
  else $error("commit command did not request a synthesis");

  a_synth_req_from_commit :
  assert property (@(posedge clk) disable iff (!rst_n) seq_synth_req |-> chk_commit_prev)
  else $error("synthesis requested without a commit command");

  // ---------------------------------------------------------------------------
  // Coefficient banks
  // ---------------------------------------------------------------------------
  a_bank_on_swap_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !reg_cmd_swap |=> seq_coef_bank == chk_bank_prev && seq_coef_committed == chk_committed_prev)
  else $error("coefficient bank changed without an accepted swap");

  a_swap_installs_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_cmd_swap |=> seq_coef_bank != chk_bank_prev && seq_coef_committed == seq_coef_bank)
  else $error("swap did not make the idle bank active and committed");

  a_swap_when_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) reg_cmd_swap |-> seq_swap_ok)
  else $error("swap taken while not allowed");

  a_write_ok_excludes_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      !seq_coef_wr_ok[seq_coef_bank] && !seq_coef_wr_ok[seq_coef_committed])
  else $error("active or committed bank open to host writes");

  a_adapt_locks_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_adapt_en |-> seq_coef_wr_ok == '0 && !seq_swap_ok)
  else $error("host write or swap allowed with ADAPT_EN set");

  a_host_loaded_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_coef_wr_en |=> seq_host_loaded[chk_wr_bank_prev])
  else $error("host-loaded flag not set by a host write");

  // ---------------------------------------------------------------------------
  // Status and interrupt
  // ---------------------------------------------------------------------------
  for (genvar bit_index = 0; bit_index < VL_NUM_STATUS; bit_index++) begin : g_status
    a_set_wins :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_status_set[bit_index] |=> seq_status[bit_index])
    else $error("status bit %0d not set after its event", bit_index);

    a_sticky :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq_status[bit_index] && !reg_status_clr[bit_index] |=> seq_status[bit_index])
    else $error("status bit %0d cleared without a write", bit_index);

    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        reg_status_clr[bit_index] && !seq_status_set[bit_index] |=> !seq_status[bit_index])
    else $error("status bit %0d not cleared by its write", bit_index);

    a_no_spurious_set :
    assert property (@(posedge clk) disable iff (!rst_n)
        !seq_status[bit_index] && !seq_status_set[bit_index] |=> !seq_status[bit_index])
    else $error("status bit %0d set without an event", bit_index);
  end

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) seq_irq == |(seq_status & chk_irq_en_prev))
  else $error("irq differs from STATUS and IRQ_EN");

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  for (genvar counter = 0; counter < VL_NUM_CNT; counter++) begin : g_cnt
    wire  [CHK_COUNT_W-1:0] chk_count = seq_cnt[counter*VL_CNT_W+:CHK_COUNT_W];
    wire                    chk_overflow = seq_cnt[counter*VL_CNT_W+CHK_COUNT_W];
    logic [CHK_COUNT_W-1:0] chk_count_prev;
    logic                   chk_overflow_prev;
    logic                   chk_clear_prev;

    always_ff @(posedge clk) begin
      chk_count_prev    <= chk_count;
      chk_overflow_prev <= chk_overflow;
      chk_clear_prev    <= reg_cnt_clr[counter];
    end

    a_no_decrease :
    assert property (@(posedge clk) disable iff (!rst_n) !chk_clear_prev |->
        chk_count == chk_count_prev || chk_count == chk_count_prev + 1'b1)
    else $error("counter %0d moved by other than zero or one without a clear", counter);

    a_overflow_sticky :
    assert property (@(posedge clk) disable iff (!rst_n) !chk_clear_prev && chk_overflow_prev
        |-> chk_overflow)
    else $error("counter %0d lost its overflow bit without a clear", counter);

    a_clear_result :
    assert property (@(posedge clk) disable iff (!rst_n) chk_clear_prev |->
        chk_count <= 1 && !chk_overflow)
    else $error("counter %0d above one or overflowed after a clear", counter);

    a_overflow_status :
    assert property (@(posedge clk) disable iff (!rst_n) chk_overflow && !chk_overflow_prev |->
        seq_status[VL_ST_CNT_OVF])
    else $error("counter %0d overflowed without CNT_OVF", counter);
  end

endmodule
