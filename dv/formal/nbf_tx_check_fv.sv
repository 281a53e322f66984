// Descriptor checker cut out of the fetch proof, its outcome is free
module nbf_tx_check
  import nbf_tx_pkg::*;
#(
    parameter int unsigned NCH = 64
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  tx_frame_t                      frame_i,
    input  logic                           start_i,
    input  logic            [TxEventW-1:0] event_i,
    input  logic                           beat_i,
    input  logic            [ TxBeatW-1:0] beat_index_i,
    input  logic         [TxAxiDataW-1:0] beat_data_i,
    input  logic                           beat_error_i,
    input  logic                           beat_last_i,
    output logic                           done_o,
    output tx_desc_status_e                status_o,
    output logic            [ TxSpanW-1:0] span_o,
    output tx_header_t                     header_o
);

  (* anyseq *) tx_desc_status_e status;
  (* anyseq *) logic [TxSpanW-1:0] span;
  (* anyseq *) tx_header_t header;

  // The outcome comes in the cycle after the rlast beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o <= 1'b0;
    end else begin
      done_o <= beat_i && beat_last_i;
    end
  end

  assign status_o = status;
  assign span_o   = span;
  assign header_o = header;

endmodule
