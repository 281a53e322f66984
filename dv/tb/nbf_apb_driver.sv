// APB4 master
class nbf_apb_driver;
  virtual nbf_apb_if vif;
  int max_wait = 64;
  semaphore bus;

  function new(virtual nbf_apb_if vif);
    this.vif = vif;
    bus = new(1);
  endfunction

  task idle();
    @(vif.cb);
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= 1'b0;
    vif.cb.paddr <= '0;
    vif.cb.pwdata <= '0;
    vif.cb.pstrb <= '0;
    vif.cb.pprot <= '0;
  endtask

  task access (bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
               output bit [31:0] rdata, output bit slverr);
    int waits = 0;
    bus.get();
    @(vif.cb);
    vif.cb.psel <= 1'b1;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= write;
    vif.cb.paddr <= addr;
    vif.cb.pwdata <= write ? wdata : 32'd0;
    vif.cb.pstrb <= write ? strb : 4'd0;
    vif.cb.pprot <= 3'd0;
    @(vif.cb);
    vif.cb.penable <= 1'b1;
    do begin
      @(vif.cb);
      waits++;
      if (waits > max_wait) begin
        nbf_log::error($sformatf("apb: no pready within %0d cycles at 0x%03h", max_wait, addr));
        break;
      end
    end while (vif.cb.pready !== 1'b1);
    rdata  = vif.cb.prdata;
    slverr = vif.cb.pslverr;
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    bus.put();
  endtask

  task write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, bit expect_error = 1'b0);
    bit [31:0] rdata;
    bit slverr;
    access (1'b1, addr, data, strb, rdata, slverr);
    if (slverr !== expect_error)
      nbf_log::error($sformatf(
                     "apb: write 0x%03h pslverr %0b, expected %0b", addr, slverr, expect_error));
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, input bit expect_error = 1'b0);
    bit slverr;
    access (1'b0, addr, 32'd0, 4'd0, data, slverr);
    if (slverr !== expect_error)
      nbf_log::error($sformatf(
                     "apb: read 0x%03h pslverr %0b, expected %0b", addr, slverr, expect_error));
  endtask

  task check(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = '1);
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) !== (expected & mask))
      nbf_log::error(
          $sformatf(
          "apb: 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data, expected, mask));
  endtask
endclass
