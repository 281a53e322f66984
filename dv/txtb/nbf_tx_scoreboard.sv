// Every output against the model in every cycle, and APB reads against the model's registers
class nbf_tx_scoreboard;
  int nch;
  nbf_tx_model model;

  longint cycles;
  longint reset_cycles;
  longint level_checks;
  longint driven_cycles;
  longint level_mismatches;
  longint unexpected_drive;
  int trig_checks;
  int trig_mismatches;
  int irq_mismatches;
  int reads;
  int reads_open;
  int read_mismatches;
  int access_errors;
  int mismatch_slot[longint];

  // A planted wrong expectation: element 0 is expected off in the first cycle from
  // plant_from in which the model drives it, so that a campaign can show it compares
  longint plant_from = -1;
  bit planted;

  function new(int nch, nbf_tx_model model);
    this.nch = nch;
    this.model = model;
  endfunction

  static function string level_name(bit [1:0] lv);
    case (lv)
      2'd0: return "off";
      2'd1: return "pos";
      2'd2: return "neg";
      default: return "clamp";
    endcase
  endfunction

  function void level_error(longint c, int e, bit [1:0] expected, logic [2:0] seen);
    level_mismatches++;
    if (model.slots.size() > 0) mismatch_slot[model.slots[$].start] = 1;
    nbf_tx_log::error($sformatf("cycle %0d element %0d: expected %s, seen pos %b neg %b clamp %b", c,
                                e, level_name(expected), seen[0], seen[1], seen[2]));
  endfunction

  function void check(longint c, const ref nbf_tx_sample_t s);
    cycles++;
    if (!s.block_rst_n) begin
      reset_cycles++;
      return;
    end

    // Elements
    for (int e = 0; e < nch; e++) begin
      logic [2:0] seen = {s.clamp[e], s.neg[e], s.pos[e]};
      bit [1:0] expected = model.level[e];
      bit [2:0] want;
      if (e == 0 && plant_from >= 0 && !planted && c >= plant_from && expected != 0) begin
        planted = 1'b1;
        expected = 0;
      end
      // The pulser outputs go low at the fall of rst_ni, before the block enters reset
      if (!s.rst_n) expected = 0;
      want = expected == 0 ? 3'b000 : 3'b001 << (expected - 1);
      level_checks++;
      if (expected != 0) driven_cycles++;
      if (seen !== want) begin
        if (expected == 0) unexpected_drive++;
        level_error(c, e, expected, seen);
      end
    end

    // Receive trigger
    trig_checks++;
    if (s.rx_trig !== model.rx_trig || s.rx_skip !== (model.rx_trig && model.rx_skip)) begin
      trig_mismatches++;
      nbf_tx_log::error($sformatf("cycle %0d: rx_trig %b rx_skip %b, expected %b %b", c, s.rx_trig,
                                  s.rx_skip, model.rx_trig, model.rx_trig && model.rx_skip));
    end

    check_irq(c, s.irq);
    if (s.psel && s.penable && s.pready === 1'b1) check_access(c, s);
  endfunction

  function void check_irq(longint c, logic irq);
    nbf_tx_view_t v;
    bit known = model.regs.view_at(c, v);
    if (known && irq === v.irq) return;
    irq_mismatches++;
    nbf_tx_log::error($sformatf("cycle %0d: irq_o %b, expected %s", c, irq,
                                known ? $sformatf("%b", v.irq) : "a value no longer kept"));
  endfunction

  function void check_access(longint c, const ref nbf_tx_sample_t s);
    int kind = nbf_tx_regs_model::kind(s.paddr);
    bit want_err = s.pwrite ? kind < 2 : kind == 0;
    bit [31:0] value;
    nbf_tx_view_t v;
    if (s.pslverr !== want_err) begin
      access_errors++;
      nbf_tx_log::error($sformatf("cycle %0d: %s 0x%03h pslverr %b, expected %b", c,
                                  s.pwrite ? "write" : "read", s.paddr, s.pslverr, want_err));
    end
    if (s.pwrite || kind == 0) return;
    reads++;
    if (model.regs.exact(s.paddr, value)) begin
      if (s.prdata !== value) begin
        read_mismatches++;
        nbf_tx_log::error($sformatf("cycle %0d: read 0x%03h gives 0x%08h, expected 0x%08h", c,
                                    s.paddr, s.prdata, value));
      end
      return;
    end

    // The value of the setup phase
    if (!model.regs.view_at(c - 1, v)) begin
      read_mismatches++;
      nbf_tx_log::error($sformatf("cycle %0d: read 0x%03h with no model view of its setup phase",
                                  c, s.paddr));
      return;
    end
    if (!nbf_tx_regs_model::view_known(v, s.paddr)) begin
      reads_open++;
      return;
    end
    value = nbf_tx_regs_model::from_view(v, s.paddr);
    if (s.prdata !== value) begin
      read_mismatches++;
      nbf_tx_log::error($sformatf("cycle %0d: read 0x%03h gives 0x%08h, expected 0x%08h", c,
                                  s.paddr, s.prdata, value));
    end
  endfunction

  function void summary();
    nbf_tx_log::info($sformatf(
                     "scoreboard: %0d cycles (%0d in reset), %0d element checks (%0d driven), %0d level mismatches, %0d trigger mismatches, %0d irq mismatches, %0d reads (%0d open), %0d read mismatches",
                     cycles, reset_cycles, level_checks, driven_cycles, level_mismatches,
                     trig_mismatches, irq_mismatches, reads, reads_open, read_mismatches));
  endfunction
endclass
