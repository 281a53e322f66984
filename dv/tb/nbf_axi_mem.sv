// AXI4 read slave with a sparse 64-bit memory, in-order bursts and injected errors
class nbf_axi_mem;
  typedef struct {
    bit [31:0] addr;
    int beats;
    longint ready_at;
    longint ar_cycle;
  } burst_t;

  virtual nbf_axi_if vif;
  nbf_rng rng;
  bit [63:0] mem[bit [31:0]];
  bit [1:0] resp_map[bit [31:0]];
  nbf_adc_driver adc;
  // A held beat waits until this plan index, and every later beat waits behind it
  int hold_index[bit [31:0]];
  // A held beat waits until this cycle, counted from the start of the plan
  longint hold_cycle[bit [31:0]];
  longint delivered_at[bit [31:0]];
  int latency = 64;
  int arready_percent = 100;
  longint cycle;
  bit verbose;

  burst_t inflight[$];
  int beat;
  bit rvalid_q;
  bit arready_q;

  // Statistics
  int bursts;
  int beats_sent;
  int max_outstanding;
  longint ar_at[bit [31:0]];
  // Every burst in the order of its address handshake
  burst_t requests[$];

  function new(virtual nbf_axi_if vif, nbf_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  function void load(bit [31:0] addr, const ref bit [63:0] words[$]);
    foreach (words[j]) mem[(addr>>3)+j] = words[j];
  endfunction

  function bit [63:0] peek(bit [31:0] addr);
    if (mem.exists(addr >> 3)) return mem[addr>>3];
    return {~addr, addr};
  endfunction

  function bit released(bit [31:0] addr);
    if (hold_index.exists(
            addr
        ) && !(adc.started && cycle >= adc.base + 2 * longint'(hold_index[addr])))
      return 1'b0;
    if (hold_cycle.exists(addr) && !(adc.started && cycle >= adc.base + hold_cycle[addr]))
      return 1'b0;
    return 1'b1;
  endfunction

  function bit [1:0] resp_at(bit [31:0] addr);
    return resp_map.exists(addr) ? resp_map[addr] : 2'b00;
  endfunction

  // Words and responses as a fetch of count words from addr would see them
  function void fetch(bit [31:0] addr, int count, ref bit [63:0] words[$], ref bit [1:0] resp[$]);
    words.delete();
    resp.delete();
    for (int j = 0; j < count; j++) begin
      words.push_back(peek(addr + 32'(8 * j)));
      resp.push_back(resp_at(addr + 32'(8 * j)));
    end
  endfunction

  // Cycles from the burst that starts a table to the arrival of its last word, -1 if never read
  function longint fetch_cycles(bit [31:0] base, int words);
    bit [31:0] last = base + 32'(8 * (words - 1));
    if (!ar_at.exists(base) || !delivered_at.exists(last)) return -1;
    return delivered_at[last] - ar_at[base];
  endfunction

  function void check_ar(bit [31:0] addr, int len, bit [2:0] size, bit [1:0] burst, bit id);
    if (size != 3'd3) nbf_log::error($sformatf("axi: arsize %0d at 0x%08h", size, addr));
    if (burst != 2'b01) nbf_log::error($sformatf("axi: arburst %0d at 0x%08h", burst, addr));
    if (id != 1'b0) nbf_log::error($sformatf("axi: arid 1 at 0x%08h", addr));
    if (len > 63) nbf_log::error($sformatf("axi: arlen %0d at 0x%08h", len, addr));
    if (addr[2:0] != 3'd0) nbf_log::error($sformatf("axi: unaligned araddr 0x%08h", addr));
    if (int'(addr[11:0]) + 8 * (len + 1) > 4096)
      nbf_log::error($sformatf("axi: burst at 0x%08h of %0d beats crosses 4 KB", addr, len + 1));
    if (int'(addr[8:0]) + 8 * (len + 1) > 512)
      nbf_log::error($sformatf("axi: burst at 0x%08h of %0d beats crosses 512 bytes", addr, len + 1
                     ));
  endfunction

  task run();
    forever begin
      @(vif.cb);
      cycle++;
      if (!vif.rst_n) begin
        inflight.delete();
        beat = 0;
        rvalid_q = 1'b0;
        arready_q = 1'b0;
        vif.cb.rvalid  <= 1'b0;
        vif.cb.arready <= 1'b0;
        continue;
      end

      // Read beat taken at this edge
      if (rvalid_q && vif.cb.rready === 1'b1) begin
        bit [31:0] addr = inflight[0].addr + 32'(8 * beat);
        delivered_at[addr] = cycle - 1;
        beats_sent++;
        beat++;
        if (beat == inflight[0].beats) begin
          void'(inflight.pop_front());
          beat = 0;
        end
      end

      // Address taken at this edge
      if (arready_q && vif.cb.arvalid === 1'b1) begin
        burst_t b;
        b.addr = vif.cb.araddr;
        b.beats = int'(vif.cb.arlen) + 1;
        b.ar_cycle = cycle - 1;
        b.ready_at = cycle - 1 + longint'(latency);
        check_ar(b.addr, int'(vif.cb.arlen), vif.cb.arsize, vif.cb.arburst, vif.cb.arid);
        inflight.push_back(b);
        if (verbose) nbf_log::info($sformatf("axi: burst 0x%08h, %0d beats", b.addr, b.beats));
        bursts++;
        ar_at[b.addr] = b.ar_cycle;
        requests.push_back(b);
        if (inflight.size() > max_outstanding) max_outstanding = inflight.size();
        if (inflight.size() > MaxOutstanding)
          nbf_log::error($sformatf("axi: %0d bursts outstanding", inflight.size()));
      end

      // Next read beat
      rvalid_q = 1'b0;
      if (inflight.size() > 0 && cycle >= inflight[0].ready_at) begin
        bit [31:0] addr = inflight[0].addr + 32'(8 * beat);
        if (released(addr)) begin
          rvalid_q = 1'b1;
          vif.cb.rdata <= peek(addr);
          vif.cb.rresp <= resp_at(addr);
          vif.cb.rlast <= beat == inflight[0].beats - 1;
          vif.cb.rid   <= 1'b0;
        end
      end
      vif.cb.rvalid <= rvalid_q;

      arready_q = arready_percent >= 100 || rng.chance(arready_percent);
      vif.cb.arready <= arready_q;
    end
  endtask
endclass
