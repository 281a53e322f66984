// Output lines that the framing rules of the processor give for the receive lines of the link
class nbf_flowpair_map;
  localparam int MaxBeats = 16384;

  nbf_flow_cfg cfg;
  bit check_numbers = 1'b1;
  nbf_flowpair_exp_t expected[$];

  // Counts for the processor's counters
  int input_lines;
  int discarded;
  int gaps;
  int lost_packets;
  int iq_lines;
  int flow_lines;
  int compared;
  int mismatches;

  function void lose(string why, int rx_index);
    lost_packets++;
    nbf_log::info($sformatf(
                  "map: packet left without its last member at link line %0d (%s)", rx_index, why));
  endfunction

  // Every receive line in link order. The first one after reset is discarded and aligns the
  // position of the next, and the test sets ENABLE before that next line begins.
  function void build(const ref nbf_flowpair_rx_t rx[$]);
    int frame = cfg.frame_size();
    int position = 0;
    bit aligned = 1'b0;
    bit [15:0] last_no = 0;

    // Open packet
    bit open = 1'b0;
    int packet = 0;
    bit packet_damaged = 1'b0;
    bit packet_invalid = 1'b0;
    bit [15:0] packet_up = 0;
    bit [15:0] packet_block = 0;
    int packet_depths = 0;
    int packet_first = 0;

    expected.delete();
    foreach (rx[k]) begin
      int length = rx[k].beats < MaxBeats ? rx[k].beats : MaxBeats;
      int outputs = (length + cfg.decim - 1) / cfg.decim;
      bit long_line = rx[k].beats > MaxBeats;
      bit gap = 1'b0;
      int skipped = 0;
      int p;
      input_lines++;

      // Alignment
      if (!aligned) begin
        aligned = 1'b1;
        discarded++;
        last_no = rx[k].number;
        if (check_numbers)
          position = int'((32'(last_no) + 32'd1 + 32'd65536 - 32'(cfg.origin)) % 32'd65536) % frame;
        continue;
      end

      // Numbers
      if (check_numbers && rx[k].number != 16'(last_no + 16'd1)) begin
        gap = 1'b1;
        skipped = int'(16'(rx[k].number - last_no - 16'd1));
        gaps++;
      end
      p = position;

      if (p < cfg.iq_lines) begin
        nbf_flowpair_exp_t e;
        e.kind = 1'b0;
        e.number = rx[k].number;
        e.count = ((cfg.beams + 1) / 2) * outputs;
        e.up_flags = rx[k].flags;
        e.block = '0;
        e.block[BlockLineGap] = gap;
        e.block[BlockLongLine] = long_line;
        e.block_mask = ~(16'd1 << BlockIqSat);
        e.rx_index = k;
        e.first_rx = k;
        expected.push_back(e);
        iq_lines++;
      end else begin
        int member = (p - cfg.iq_lines) % cfg.ensemble;
        int index = (p - cfg.iq_lines) / cfg.ensemble;
        int covered = outputs - cfg.flow_start;
        if (covered < 0) covered = 0;
        if (covered > cfg.flow_length) covered = cfg.flow_length;

        if (open && packet != index) begin
          lose("another packet", k);
          open = 1'b0;
        end
        if (!open) begin
          open = 1'b1;
          packet = index;
          packet_damaged = member != 0;
          packet_invalid = 1'b0;
          packet_up = 0;
          packet_block = 0;
          packet_depths = cfg.flow_length;
          packet_first = k;
        end
        packet_up |= rx[k].flags;
        if ((rx[k].flags & 16'(cfg.invalid_mask)) != 0) packet_invalid = 1'b1;
        if (gap) begin
          packet_block[BlockLineGap] = 1'b1;
          packet_damaged = 1'b1;
        end
        if (long_line) packet_block[BlockLongLine] = 1'b1;
        if (covered < packet_depths) packet_depths = covered;

        if (member == cfg.ensemble - 1) begin
          nbf_flowpair_exp_t e;
          e.kind = 1'b1;
          e.number = rx[k].number;
          e.count = cfg.beams * packet_depths;
          e.up_flags = packet_up;
          e.block = packet_block;
          e.block[BlockMemberInvalid] = packet_invalid;
          e.block[BlockShortMember] = packet_depths < cfg.flow_length;
          e.block[BlockPacketDamaged] = packet_damaged;
          e.block_mask = ~((16'd1 << BlockIqSat) | (16'd1 << BlockFlowSat));
          e.rx_index = k;
          e.first_rx = packet_first;
          expected.push_back(e);
          flow_lines++;
          open = 1'b0;
        end else if (gap && member + 1 + skipped >= cfg.ensemble) begin
          lose("gap", k);
          open = 1'b0;
        end
      end

      position = (p + 1 + skipped) % frame;
      last_no  = rx[k].number;
    end

  endfunction

  function string line_text(bit kind, bit [15:0] number, int count, bit [15:0] up,
                            bit [15:0] block);
    return $sformatf(
        "%s line %0d, %0d beats, flags 0x%04h 0x%04h",
        kind ? "flow" : "I/Q",
        number,
        count,
        up,
        block
    );
  endfunction

  // Output lines in order against the expected ones, with their beat counts as sent and as
  // counted on the stream
  function void compare(const ref nbf_flowpair_out_t seen[$]);
    int n = expected.size() > seen.size() ? expected.size() : seen.size();
    for (int j = 0; j < n; j++) begin
      string why = "";
      if (j >= seen.size()) begin
        mismatches++;
        nbf_log::error($sformatf(
                       "output line %0d missing: expected %s for link lines %0d to %0d",
                       j,
                       line_text(
                           expected[j].kind,
                           expected[j].number,
                           expected[j].count,
                           expected[j].up_flags,
                           expected[j].block
                       ),
                       expected[j].first_rx,
                       expected[j].rx_index
                       ));
        continue;
      end
      if (j >= expected.size()) begin
        mismatches++;
        nbf_log::error($sformatf(
                       "output line %0d extra: %s",
                       j,
                       line_text(
                           seen[j].kind,
                           seen[j].number,
                           seen[j].count,
                           seen[j].up_flags,
                           seen[j].block
                       )
                       ));
        continue;
      end

      // Stream form of the line
      if (seen[j].count != seen[j].beats) why = {why, " count field"};
      if (seen[j].wrong_kind != 0) why = {why, " kind of data beats"};
      if (seen[j].block[15:7] != 0 || (!seen[j].kind && seen[j].block[6:3] != 0))
        why = {why, " unused block flags"};

      // Mapping
      if (seen[j].kind != expected[j].kind) why = {why, " kind"};
      if (seen[j].number != expected[j].number) why = {why, " number"};
      if (seen[j].beats != expected[j].count) why = {why, " beats"};
      if (seen[j].up_flags != expected[j].up_flags) why = {why, " upstream flags"};
      if (((seen[j].block ^ expected[j].block) & expected[j].block_mask) != 0)
        why = {why, " block flags"};

      if (why == "") begin
        compared++;
        continue;
      end
      mismatches++;
      nbf_log::error($sformatf(
                     "output line %0d for link lines %0d to %0d:%s wrong, seen in cycle %0d %s (count field %0d, %0d beats of the other kind), expected %s",
                     j,
                     expected[j].first_rx,
                     expected[j].rx_index,
                     why,
                     seen[j].at,
                     line_text(
                         seen[j].kind,
                         seen[j].number,
                         seen[j].beats,
                         seen[j].up_flags,
                         seen[j].block
                     ),
                     seen[j].count,
                     seen[j].wrong_kind,
                     line_text(
                         expected[j].kind,
                         expected[j].number,
                         expected[j].count,
                         expected[j].up_flags,
                         expected[j].block
                     )
                     ));
    end
  endfunction
endclass
