// Samples the ports every cycle and steps the model and the scoreboard
class nbf_tx_monitor;
  virtual nbf_tx_if vif;
  nbf_tx_model model;
  nbf_tx_scoreboard sb;
  longint now;
  event stepped;
  nbf_tx_sample_t last;

  function new(virtual nbf_tx_if vif, nbf_tx_model model, nbf_tx_scoreboard sb);
    this.vif = vif;
    this.model = model;
    this.sb = sb;
  endfunction

  task run();
    forever begin
      nbf_tx_sample_t s;
      longint c;
      @(vif.mon);
      c = vif.mon.cycle;
      s.rst_n = vif.mon.rst_n === 1'b1;
      s.block_rst_n = vif.mon.block_rst_n === 1'b1;
      s.psel = vif.mon.psel === 1'b1;
      s.penable = vif.mon.penable === 1'b1;
      s.pwrite = vif.mon.pwrite === 1'b1;
      s.paddr = vif.mon.paddr;
      s.pwdata = vif.mon.pwdata;
      s.pstrb = vif.mon.pstrb;
      s.prdata = vif.mon.prdata;
      s.pready = vif.mon.pready;
      s.pslverr = vif.mon.pslverr;
      s.irq = vif.mon.irq;
      s.arvalid = vif.mon.arvalid;
      s.arready = vif.mon.arready === 1'b1;
      s.araddr = vif.mon.araddr;
      s.arlen = vif.mon.arlen;
      s.arsize = vif.mon.arsize;
      s.arburst = vif.mon.arburst;
      s.arid = vif.mon.arid;
      s.rvalid = vif.mon.rvalid === 1'b1;
      s.rready = vif.mon.rready;
      s.rlast = vif.mon.rlast === 1'b1;
      s.rresp = vif.mon.rresp;
      s.rdata = vif.mon.rdata;
      s.sync = vif.mon.sync === 1'b1;
      s.inhibit = vif.mon.inhibit === 1'b1;
      s.sample = vif.mon.sample === 1'b1;
      s.pos = 64'(vif.mon.tx_pos);
      s.neg = 64'(vif.mon.tx_neg);
      s.clamp = 64'(vif.mon.tx_clamp);
      s.rx_trig = vif.mon.rx_trig;
      s.rx_skip = vif.mon.rx_skip;
      model.step(c, s);
      sb.check(c, s);
      last = s;
      now = c + 1;
      ->stepped;
    end
  endtask
endclass
