// Gate-level reset from an unknown state, for Icarus with the cell models
`timescale 1ns / 1ps

module nbf_gls_reset;

  localparam int Nch = 16;
  localparam int ResetCycles = 8;
  localparam int RunCycles = 200;
  localparam logic [31:0] IdValue = 32'h4E42_4631;

  logic clk = 1'b0;
  always #5.208 clk = ~clk;

  // Inputs held idle
  logic          rst_n;
  logic [  11:0] paddr;
  logic          psel;
  logic          penable;
  logic [  31:0] prdata;

  // Control outputs under check
  logic          pready;
  logic          pslverr;
  logic          irq;
  logic          arvalid;
  logic          rready;
  logic          tvalid;
  logic          tlast;

  // Outputs not checked
  logic [  31:0] araddr;
  logic [   7:0] arlen;
  logic [   2:0] arsize;
  logic [   1:0] arburst;
  logic          arid;
  logic [  63:0] tdata;
  logic [   7:0] tuser;

  nbf_top dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .adc_data_i     ({Nch * 16{1'b0}}),
      .adc_valid_i    ({Nch{1'b0}}),
      .trig_i         (1'b0),
      .trig_skip_i    (1'b0),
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
      .m_axi_rready_o (rready),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(1'b1),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .m_axis_tlast_o (tlast)
  );

  int checks = 0;
  int unknown = 0;
  logic checking = 1'b0;

  // Control outputs on every falling edge once checking starts
  always @(negedge clk) begin
    if (checking) begin
      checks++;
      // Icarus 13 gets $isunknown wrong on a concatenation, so reduce with XOR instead
      if ((^{pready, pslverr, irq, arvalid, rready, tvalid, tlast}) === 1'bx) begin
        unknown++;
        if (unknown <= 10)
          $display("%0t: unknown control output pready=%b pslverr=%b irq=%b arvalid=%b rready=%b tvalid=%b tlast=%b",
                   $time, pready, pslverr, irq, arvalid, rready, tvalid, tlast);
      end
    end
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

    // The reset falls after time 0, so every flop starts unknown. The block takes
    // rst_ni on the clock and is in reset from the third edge with rst_ni low.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    checking = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (RunCycles) @(posedge clk);
    read_id(id, id_ok);
    repeat (4) @(posedge clk);
    checking = 1'b0;

    $display("%0d checks of the control outputs, %0d with an unknown value", checks, unknown);
    if (id_ok) $display("ID register reads 0x%08h", id);
    else $display("ID register read never saw pready");
    if (unknown == 0 && checks > RunCycles && id_ok && id === IdValue) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
