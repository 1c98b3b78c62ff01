class spw_env;
  virtual spw_l1d_if vif;
  spw_scoreboard sb;
  spw_access_driver driver;
  spw_rsp_monitor monitor;
  spw_l2_model l2;
  spw_apb_driver apb;
  longint cycle;

  function new(virtual spw_l1d_if vif);
    this.vif = vif;
    sb = new;
    driver = new(vif, sb);
    monitor = new(vif, sb);
    l2 = new(vif, sb);
    apb = new(vif);
  endfunction

  // drive on the falling edge, sample just after it once inputs settle
  task run();
    apb.idle();
    vif.req_valid = 1'b0;
    vif.l2_rsp_valid = 1'b0;
    vif.l2_req_ready = 1'b0;
    fork
      forever begin
        @(posedge vif.clk);
        cycle++;
      end
      forever begin
        @(negedge vif.clk);
        driver.cycle = cycle;
        monitor.cycle = cycle;
        l2.cycle = cycle;
        driver.drive();
        l2.drive();
        #1;
        monitor.sample();
        driver.sample();
        l2.sample();
      end
    join_none
  endtask
endclass
