// Gate-level reset of the transmit beamformer from an unknown state, for Icarus with the cell models
`timescale 1ns / 1ps

module nbf_gls_tx_reset;

  localparam int Nch = 16;
  localparam int ResetCycles = 8;
  localparam int RunCycles = 200;
  localparam int ReleaseEdges = 3;
  localparam logic [31:0] IdValue = 32'h4E42_5458;

  logic clk = 1'b0;
  always #5.208 clk = ~clk;

  // Inputs held idle
  logic           rst_n;
  logic [   11:0] paddr;
  logic           psel;
  logic           penable;

  // Outputs under check
  logic [Nch-1:0] tx_pos;
  logic [Nch-1:0] tx_neg;
  logic [Nch-1:0] tx_clamp;
  logic           rx_trig;
  logic           rx_skip;
  logic [   31:0] prdata;
  logic           pready;
  logic           pslverr;
  logic           irq;
  logic [   31:0] araddr;
  logic [    7:0] arlen;
  logic [    2:0] arsize;
  logic [    1:0] arburst;
  logic           arid;
  logic           arvalid;
  logic           rready;

  nbf_tx_top dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .tx_pos_o       (tx_pos),
      .tx_neg_o       (tx_neg),
      .tx_clamp_o     (tx_clamp),
      .rx_trig_o      (rx_trig),
      .rx_skip_o      (rx_skip),
      .sample_i       (1'b0),
      .sync_i         (1'b0),
      .inhibit_i      (1'b0),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (1'b0),
      .paddr_i        (paddr),
      .pwdata_i       (32'd0),
      .pstrb_i        (4'd0),
      .pprot_i        (3'd0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arid_o   (arid),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(1'b0),
      .m_axi_rdata_i  (64'd0),
      .m_axi_rresp_i  (2'd0),
      .m_axi_rlast_i  (1'b0),
      .m_axi_rid_i    (1'b0),
      .m_axi_rvalid_i (1'b0),
      .m_axi_rready_o (rready)
  );

  int checks = 0;
  int unknown = 0;
  int driven = 0;
  int pulser_checks = 0;
  int pulser_high = 0;
  logic checking = 1'b0;
  logic pulser_checking = 1'b0;

  // The pulser outputs on every falling edge from the fall of rst_ni, before the rest of the
  // block is in reset
  always @(negedge clk) begin
    if (pulser_checking) begin
      pulser_checks++;
      if ((|{tx_pos, tx_neg, tx_clamp}) !== 1'b0) begin
        pulser_high++;
        if (pulser_high <= 10)
          $display("%0t: pulser output not low pos=%b neg=%b clamp=%b", $time, tx_pos, tx_neg,
                   tx_clamp);
      end
    end
  end

  // Every output on every falling edge once checking starts
  always @(negedge clk) begin
    if (checking) begin
      checks++;
      // Icarus 13 gets $isunknown wrong on a concatenation, so reduce with XOR instead
      if ((^{tx_pos, tx_neg, tx_clamp, rx_trig, rx_skip, prdata, pready, pslverr, irq, araddr,
             arlen, arsize, arburst, arid, arvalid, rready}) === 1'bx) begin
        unknown++;
        if (unknown <= 10)
          $display("%0t: unknown output pos=%b neg=%b clamp=%b trig=%b skip=%b pready=%b pslverr=%b irq=%b arvalid=%b rready=%b prdata=%h araddr=%h",
                   $time, tx_pos, tx_neg, tx_clamp, rx_trig, rx_skip, pready, pslverr, irq,
                   arvalid, rready, prdata, araddr);
      end
      if ((|{tx_pos, tx_neg, tx_clamp, rx_trig, rx_skip}) !== 1'b0) begin
        driven++;
        if (driven <= 10)
          $display("%0t: pulser or trigger output not low pos=%b neg=%b clamp=%b trig=%b skip=%b",
                   $time, tx_pos, tx_neg, tx_clamp, rx_trig, rx_skip);
      end
    end
  end

  // Rising edges from the release of rst_ni to the first cycle with pready and rready high
  int release_edges = 0;
  logic released = 1'b0;

  initial begin
    @(negedge rst_n);
    @(posedge rst_n);
    do begin
      @(posedge clk);
      release_edges++;
      @(negedge clk);
    end while (!(pready === 1'b1 && rready === 1'b1) && release_edges < 100);
    released = pready === 1'b1 && rready === 1'b1;
  end

  // APB read of the ID register, sampled on falling edges to stay clear of the clock
  task automatic read_id(output logic [31:0] data, output logic ok);
    int waited = 0;
    @(posedge clk);
    #1;
    paddr = 12'h000;
    psel  = 1'b1;
    @(posedge clk);
    #1;
    penable = 1'b1;
    @(negedge clk);
    while (pready !== 1'b1 && waited < 16) begin
      @(negedge clk);
      waited++;
    end
    data = prdata;
    ok   = pready === 1'b1;
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    logic [31:0] id;
    logic        id_ok;
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = 12'h000;

    // The reset falls after time 0, so every flop starts unknown. The pulser flops are
    // cleared at once, and the rest of the block takes rst_ni on the clock and is in
    // reset from the third edge with rst_ni low.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    pulser_checking = 1'b1;
    repeat (3) @(posedge clk);
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (RunCycles) @(posedge clk);
    read_id(id, id_ok);
    repeat (4) @(posedge clk);
    checking = 1'b0;
    pulser_checking = 1'b0;

    $display("%0d checks of every output, %0d with an unknown value, %0d with a pulser or trigger output high",
             checks, unknown, driven);
    if (released)
      $display("pready and rready high from rising edge %0d after the release of rst_ni",
               release_edges);
    else $display("pready and rready never high after the release of rst_ni");
    $display("%0d checks of the pulser outputs from the fall of rst_ni, %0d not low", pulser_checks,
             pulser_high);
    if (id_ok) $display("ID register reads 0x%08h", id);
    else $display("ID register read never saw pready");
    if (unknown == 0 && driven == 0 && pulser_high == 0 && pulser_checks > checks &&
        checks > RunCycles && released &&
        release_edges == ReleaseEdges && id_ok && id === IdValue)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
