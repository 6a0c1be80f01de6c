// ============================================================================
// vl_tb_apb_master.svh : APB4 requester with random idle cycles
// ============================================================================

class vl_apb_master;
  virtual vl_apb_if vif;
  vl_rng            rng;

  int               idle_max = 3;
  bit               skip_idle = 1'b0;

  // result of the last transfer
  int               done_edge;
  int               wait_states;
  bit               aborted;
  int               transfers;

  function new(virtual vl_apb_if vif, vl_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  // One transfer. A reset in mid-transfer drops the request at once and
  // returns with aborted set.
  task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                output bit [31:0] rdata, output bit err);
    int        idle = skip_idle ? 0 : rng.range(0, idle_max);
    bit [31:0] bus_data;
    bit [ 2:0] bus_prot;
    aborted = 1'b0;
    rdata = '0;
    err = 1'b0;
    wait_states = 0;
    skip_idle = 1'b0;
    repeat (idle) @(posedge vif.clk);
    if (!vif.rst_n) begin
      aborted = 1'b1;
      return;
    end

    // setup phase
    bus_data = write ? wdata : rng.word();
    bus_prot = 3'(rng.below(8));
    vif.drive_psel(1'b1);
    vif.drive_penable(1'b0);
    vif.drive_request(write, addr, bus_data, write ? strb : 4'b0000, bus_prot);
    @(posedge vif.clk or negedge vif.rst_n);
    if (!vif.rst_n) begin
      drop();
      return;
    end

    // access phase until pready
    vif.drive_penable(1'b1);
    forever begin
      @(posedge vif.clk or negedge vif.rst_n);
      if (!vif.rst_n) begin
        drop();
        return;
      end
      if (vif.pready === 1'b1) break;
      wait_states++;
    end
    rdata = vif.prdata;
    err = vif.pslverr;
    done_edge = vif.edge_num;
    transfers++;
    vif.drive_psel(1'b0);
    vif.drive_penable(1'b0);
  endtask

  function void drop();
    aborted = 1'b1;
    vif.drive_psel(1'b0);
    vif.drive_penable(1'b0);
  endfunction

  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit err);
    bit [31:0] unused;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output bit err);
    transfer(1'b0, addr, '0, 4'b0000, data, err);
  endtask
endclass
