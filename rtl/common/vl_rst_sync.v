// ============================================================================
// vl_rst_sync.v : reset synchronizer, asynchronous assert, synchronous release
// ============================================================================
module vl_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_n_sync
);

  reg sync_rst_n_s1;
  reg sync_rst_n_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_rst_n_s1 <= 1'b0;
      sync_rst_n_s2 <= 1'b0;
    end else begin
      sync_rst_n_s1 <= 1'b1;
      sync_rst_n_s2 <= sync_rst_n_s1;
    end
  end

  assign rst_n_sync = sync_rst_n_s2;

endmodule
