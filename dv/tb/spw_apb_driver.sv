class spw_apb_driver;
  virtual spw_l1d_if vif;
  bit busy;

  function new(virtual spw_l1d_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.apb_psel = 1'b0;
    vif.apb_penable = 1'b0;
    vif.apb_pwrite = 1'b0;
    vif.apb_paddr = '0;
    vif.apb_pwdata = '0;
  endfunction

  task transfer(bit write, bit [11:0] address, bit [31:0] wdata, output bit [31:0] rdata,
                output bit slverr);
    int waited = 0;
    while (busy) @(negedge vif.clk);
    busy = 1'b1;
    @(negedge vif.clk);
    vif.apb_psel = 1'b1;
    vif.apb_penable = 1'b0;
    vif.apb_pwrite = write;
    vif.apb_paddr = address;
    vif.apb_pwdata = wdata;
    @(negedge vif.clk);
    vif.apb_penable = 1'b1;
    forever begin
      #1;
      if (vif.apb_pready) break;
      if (++waited > 1000) fail($sformatf("APB access to %h never completed", address));
      @(negedge vif.clk);
    end
    rdata = vif.apb_prdata;
    slverr = vif.apb_pslverr;
    @(negedge vif.clk);
    idle();
    busy = 1'b0;
  endtask

  task write(bit [11:0] address, bit [31:0] wdata, output bit slverr);
    bit [31:0] unused;
    transfer(1'b1, address, wdata, unused, slverr);
  endtask

  task read(bit [11:0] address, output bit [31:0] rdata, output bit slverr);
    transfer(1'b0, address, '0, rdata, slverr);
  endtask
endclass
