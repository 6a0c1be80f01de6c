// ============================================================================
// vl_pk_chk.sv : peak allocation checker for vl_pk
// ============================================================================
module vl_pk_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       x_valid,
    input logic       x_tag,
    input logic [1:0] fsc_ctx_active,
    input logic [1:0] fsc_ctx_bank,
    input logic       pk_start,
    input logic [2:0] pk_gen,
    input logic       pk_bank,
    input logic       pk_qualified,
    input logic       pk_unserved
);

  `include "vl_defs.vh"

  localparam int CHK_BUSY_W = 8;
  localparam int CHK_BUSY_CYC = VL_PULSE_LEN - 1;

  // ---------------------------------------------------------------------------
  // Shadow busy counters
  // ---------------------------------------------------------------------------
  logic [CHK_BUSY_W-1:0] chk_busy_cnt[VL_NUM_GEN];
  logic [VL_NUM_GEN-1:0] chk_busy;
  logic [VL_NUM_GEN-1:0] chk_below;

  // The shadow state clears synchronously, because rst_n also feeds every
  // disable iff and a second asynchronous use draws a lint warning.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int gen = 0; gen < VL_NUM_GEN; gen++) begin
        chk_busy_cnt[gen] <= '0;
      end
    end else begin
      for (int gen = 0; gen < VL_NUM_GEN; gen++) begin
        if (pk_start && (int'(pk_gen) == gen)) begin
          chk_busy_cnt[gen] <= CHK_BUSY_W'(CHK_BUSY_CYC);
        end else if (chk_busy_cnt[gen] != 0) begin
          chk_busy_cnt[gen] <= chk_busy_cnt[gen] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int gen = 0; gen < VL_NUM_GEN; gen++) begin
      chk_busy[gen]  = (chk_busy_cnt[gen] != 0);
      chk_below[gen] = (gen < int'(pk_gen));
    end
  end

  // ---------------------------------------------------------------------------
  // Served once or counted once
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) pk_qualified |-> (pk_start ^ pk_unserved))
  else $error("qualified peak not served or counted exactly once");

  assert property (@(posedge clk) disable iff (!rst_n) (pk_start || pk_unserved) |-> pk_qualified)
  else $error("start or unserved pulse without a qualified peak");

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  assert property (@(posedge clk) disable iff (!rst_n) pk_start |-> (int'(pk_gen) < VL_NUM_GEN))
  else $error("start names a generator that does not exist");

  assert property (@(posedge clk) disable iff (!rst_n) pk_start |-> !chk_busy[pk_gen])
  else $error("start given to a busy generator");

  assert property (@(posedge clk) disable iff (!rst_n)
      pk_start |-> ((chk_busy & chk_below) == chk_below))
  else $error("start skipped a lower-numbered free generator");

  assert property (@(posedge clk) disable iff (!rst_n) pk_unserved |-> (&chk_busy))
  else $error("peak counted as unserved while a generator was free");

  assert property (@(posedge clk) disable iff (!rst_n) pk_start |=> !pk_start)
  else $error("two starts in consecutive cycles");

  // ---------------------------------------------------------------------------
  // Alignment with the peak slot
  // ---------------------------------------------------------------------------
  logic [VL_PK_LAT-1:0] chk_active_line;
  logic [VL_PK_LAT-1:0] chk_bank_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_active_line <= '0;
      chk_bank_line   <= '0;
    end else begin
      chk_active_line <= {chk_active_line[VL_PK_LAT-2:0], x_valid && fsc_ctx_active[x_tag]};
      chk_bank_line   <= {chk_bank_line[VL_PK_LAT-2:0], fsc_ctx_bank[x_tag]};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      pk_qualified |-> chk_active_line[VL_PK_LAT-1])
  else $error("qualified peak without a valid slot in an active context");

  assert property (@(posedge clk) disable iff (!rst_n)
      pk_start |-> (pk_bank == chk_bank_line[VL_PK_LAT-1]))
  else $error("start bank differs from the bank of the peak context");

  // ---------------------------------------------------------------------------
  // Known outputs
  // ---------------------------------------------------------------------------
  logic [2:0] chk_events;

  assign chk_events = {pk_start, pk_qualified, pk_unserved};

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(chk_events))
  else $error("start or event output unknown out of reset");

  assert property (@(posedge clk) disable iff (!rst_n) pk_start |-> !$isunknown({pk_gen, pk_bank}))
  else $error("start with an unknown generator or bank");

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  cover property (@(posedge clk) disable iff (!rst_n) pk_unserved);

  cover property (@(posedge clk) disable iff (!rst_n) pk_start && (int'(pk_gen) == VL_NUM_GEN - 1));

  cover property (@(posedge clk) disable iff (!rst_n) pk_start ##2 pk_start);

endmodule
