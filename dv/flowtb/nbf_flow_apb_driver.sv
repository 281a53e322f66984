// APB4 master, with accesses placed in a chosen cycle
class nbf_flow_apb_driver;
  virtual nbf_flow_if vif;
  semaphore bus;
  longint last_access;
  int waits_seen;
  bit last_slverr;

  function new(virtual nbf_flow_if vif);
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

  // The setup phase is in cycle setup_at, or at the first chance when it is 0. A
  // chained access has its setup phase in the cycle right after the previous access
  // phase. Wait states are allowed only while the block is in reset.
  task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, longint setup_at,
               output bit [31:0] rdata, output bit slverr, input bit chained = 0);
    int waits = 0;
    bus.get();
    if (!chained) @(vif.apb_cb);
    if (setup_at > 0) begin
      while (vif.apb_cb.cycle + 1 < setup_at) @(vif.apb_cb);
      if (vif.apb_cb.cycle + 1 != setup_at)
        nbf_flow_log::error($sformatf("apb: access planned for cycle %0d starts too late", setup_at
                            ));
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
      if (waits > 200) begin
        nbf_flow_log::error($sformatf("apb: no pready within 200 cycles at 0x%03h", addr));
        break;
      end
    end while (vif.apb_cb.pready !== 1'b1);
    waits_seen = waits - 1;
    last_access = vif.apb_cb.cycle;
    rdata = vif.apb_cb.prdata;
    slverr = vif.apb_cb.pslverr;
    last_slverr = slverr;
    vif.apb_cb.psel <= 1'b0;
    vif.apb_cb.penable <= 1'b0;
    bus.put();
  endtask

  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, longint setup_at = 0);
    bit [31:0] rdata;
    bit slverr;
    access (1'b1, addr, data, strb, setup_at, rdata, slverr);
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, input longint setup_at = 0);
    bit slverr;
    access (1'b0, addr, 32'd0, 4'd0, setup_at, data, slverr);
  endtask

  // Read with its setup phase in the cycle after the previous access phase
  task read_next(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    access (1'b0, addr, 32'd0, 4'd0, 0, data, slverr, 1'b1);
  endtask
endclass
