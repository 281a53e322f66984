// ADC samples, zeros with valid until the plan starts and then the plan
class nbf_adc_driver;
  virtual nbf_adc_if vif;
  nbf_stim stim;
  bit parity;
  bit [NCH-1:0] lead_off_phase;
  // Valids low until the plan starts, as from a front end that is not running yet
  bit quiet;
  bit started;
  bit start_request;
  longint cycle;
  longint base;
  event tick;

  function new(virtual nbf_adc_if vif, bit parity);
    this.vif = vif;
    this.parity = parity;
  endfunction

  // Plan index being driven, negative before the start
  function int index();
    if (!started) return -1;
    return int'((cycle - base) >>> 1);
  endfunction

  task start(nbf_stim plan);
    stim = plan;
    start_request = 1'b1;
    while (!started) @(tick);
  endtask

  task wait_index(int i);
    while (!started || cycle < base + 2 * longint'(i)) @(tick);
  endtask

  task run();
    logic [NCH*16-1:0] data;
    logic [NCH-1:0] valid;
    forever begin
      @(vif.cb);
      cycle++;
      if (start_request && !started && cycle[0] == parity) begin
        base = cycle;
        started = 1'b1;
      end

      data  = '0;
      valid = '0;
      if (!started || cycle - base >= 2 * longint'(stim.nper)) begin
        valid = (cycle[0] == parity) ? ~lead_off_phase : lead_off_phase;
        if (quiet && !started) valid = '0;
      end else begin
        int i = int'((cycle - base) >>> 1);
        bit phase = cycle[0] != parity;
        for (int c = 0; c < NCH; c++) begin
          data[16*c+:16] = stim.word[i*NCH+c];
          case (nbf_valid_e'(stim.vmode[i*NCH+c]))
            ValidNormal: valid[c] = !phase;
            ValidMissing: valid[c] = 1'b0;
            ValidOffPhase: valid[c] = phase;
            default: valid[c] = 1'b1;
          endcase
        end
      end
      vif.cb.adc_data  <= data;
      vif.cb.adc_valid <= valid;
      ->tick;
    end
  endtask
endclass
