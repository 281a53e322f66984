// APB4 master, with accesses placed in a chosen cycle
class nbf_tx_apb_driver;
  virtual nbf_tx_if vif;
  semaphore bus;
  longint last_access;

  function new(virtual nbf_tx_if vif);
    this.vif = vif;
    bus = new(1);
  endfunction

  task idle();
    @(vif.apb_cb);
    vif.apb_cb.psel <= 1'b0;
    vif.apb_cb.penable <= 1'b0;
    vif.apb_cb.pwrite <= 1'b0;
    vif.apb_cb.paddr <= '0;
    vif.apb_cb.pwdata <= '0;
    vif.apb_cb.pstrb <= '0;
    vif.apb_cb.pprot <= '0;
  endtask

  // The access phase completes in cycle at, or at the first chance when at is 0
  task access(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, longint at,
              output bit [31:0] rdata, output bit slverr);
    int waits = 0;
    bus.get();
    @(vif.apb_cb);
    if (at > 0) begin
      while (vif.apb_cb.cycle + 1 < at - 1) @(vif.apb_cb);
      if (vif.apb_cb.cycle + 1 != at - 1)
        nbf_tx_log::error($sformatf("apb: access planned for cycle %0d starts too late", at));
    end
    vif.apb_cb.psel <= 1'b1;
    vif.apb_cb.penable <= 1'b0;
    vif.apb_cb.pwrite <= write;
    vif.apb_cb.paddr <= addr;
    vif.apb_cb.pwdata <= write ? wdata : 32'd0;
    vif.apb_cb.pstrb <= write ? strb : 4'd0;
    vif.apb_cb.pprot <= 3'd0;
    @(vif.apb_cb);
    vif.apb_cb.penable <= 1'b1;
    do begin
      @(vif.apb_cb);
      waits++;
      if (waits > 64) begin
        nbf_tx_log::error($sformatf("apb: no pready within 64 cycles at 0x%03h", addr));
        break;
      end
    end while (vif.apb_cb.pready !== 1'b1);
    last_access = vif.apb_cb.cycle;
    rdata  = vif.apb_cb.prdata;
    slverr = vif.apb_cb.pslverr;
    vif.apb_cb.psel <= 1'b0;
    vif.apb_cb.penable <= 1'b0;
    bus.put();
  endtask

  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, longint at = 0);
    bit [31:0] rdata;
    bit slverr;
    access(1'b1, addr, data, strb, at, rdata, slverr);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, input longint at = 0);
    bit slverr;
    access(1'b0, addr, 32'd0, 4'd0, at, data, slverr);
  endtask
endclass
