// AXI4 read slave over a sparse 64-bit memory, with latency, stalls and injected faults
class nbf_tx_axi_mem;
  typedef struct {
    bit [31:0] addr;
    int beats;
    longint ready_at;
  } burst_t;

  virtual nbf_tx_if vif;
  nbf_tx_rng rng;
  bit [63:0] mem[bit [31:0]];

  // Per word address: error response, held beat (delivered no sooner than the
  // given cycle), and per burst address: the beat that carries rlast
  bit [1:0] resp[bit [31:0]];
  longint hold[bit [31:0]];
  int last_beat[bit [31:0]];

  int latency = 64;
  int gap_percent;
  int arready_delay;
  int arready_percent = 100;
  bit never_answer;
  bit verbose;

  burst_t inflight[$];
  int beat;
  bit rvalid_q;
  bit [31:0] beat_addr;
  int ar_wait;
  longint now;

  // Statistics
  int bursts;
  int beats_sent;
  int max_outstanding;
  longint ar_at[$];
  longint rlast_at[$];

  function new(virtual nbf_tx_if vif, nbf_tx_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function void load(bit [31:0] addr, const ref bit [63:0] words[22]);
    foreach (words[j]) mem[(addr>>3)+j] = words[j];
  endfunction

  function bit [63:0] peek(bit [31:0] addr);
    if (mem.exists(addr >> 3)) return mem[addr>>3];
    return {~addr, addr};
  endfunction

  function void poke(bit [31:0] addr, bit [63:0] value);
    mem[addr>>3] = value;
  endfunction

  function void reset();
    inflight.delete();
    beat = 0;
    rvalid_q = 1'b0;
    ar_wait = 0;
  endfunction

  task run();
    vif.arready = 1'b0;
    vif.rvalid = 1'b0;
    vif.rlast = 1'b0;
    vif.rresp = 2'b00;
    vif.rid = 1'b0;
    vif.rdata = '0;
    forever begin
      bit arready_q;
      @(vif.axi_cb);
      now = vif.axi_cb.cycle + 1;
      if (vif.axi_cb.block_rst_n !== 1'b1) begin
        reset();
        vif.axi_cb.rvalid  <= 1'b0;
        vif.axi_cb.arready <= 1'b0;
        vif.axi_cb.rlast   <= 1'b0;
        continue;
      end

      // Beat taken at this edge
      if (rvalid_q && vif.axi_cb.rready === 1'b1) begin
        beats_sent++;
        beat++;
        if (beat == inflight[0].beats) begin
          rlast_at.push_back(now - 1);
          void'(inflight.pop_front());
          beat = 0;
        end
      end

      // Address taken at this edge
      if (vif.arready === 1'b1 && vif.axi_cb.arvalid === 1'b1) begin
        burst_t b;
        b.addr = vif.axi_cb.araddr;
        b.beats = last_beat.exists(b.addr) ? last_beat[b.addr] + 1 : 22;
        b.ready_at = now - 1 + longint'(latency);
        inflight.push_back(b);
        bursts++;
        ar_at.push_back(now - 1);
        if (inflight.size() > max_outstanding) max_outstanding = inflight.size();
        if (verbose) nbf_tx_log::info($sformatf("axi: burst 0x%08h, %0d beats", b.addr, b.beats));
        ar_wait = 0;
      end

      // Next beat
      rvalid_q = 1'b0;
      if (inflight.size() > 0 && now >= inflight[0].ready_at) begin
        beat_addr = inflight[0].addr + 32'(8 * beat);
        if ((!hold.exists(beat_addr) || now >= hold[beat_addr]) &&
            !(gap_percent > 0 && rng.chance(gap_percent))) begin
          rvalid_q = 1'b1;
          vif.axi_cb.rdata <= peek(beat_addr);
          vif.axi_cb.rresp <= resp.exists(beat_addr) ? resp[beat_addr] : 2'b00;
          vif.axi_cb.rlast <= beat == inflight[0].beats - 1;
          vif.axi_cb.rid   <= 1'b0;
        end
      end
      vif.axi_cb.rvalid <= rvalid_q;
      if (!rvalid_q) vif.axi_cb.rlast <= 1'b0;

      // Address ready after a delay counted from arvalid, or at random
      if (vif.axi_cb.arvalid === 1'b1 && !(vif.arready === 1'b1)) ar_wait++;
      arready_q = !never_answer && ar_wait >= arready_delay &&
          (arready_percent >= 100 || rng.chance(arready_percent));
      vif.axi_cb.arready <= arready_q;
    end
  endtask
endclass
