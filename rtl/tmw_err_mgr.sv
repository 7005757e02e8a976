// Error manager: event counters, first-error capture and the two interrupts.
module tmw_err_mgr
  import tmw_pkg::*;
  import tmw_regs_pkg::*;
#(
  parameter tmw_pkg::tmw_cfg_t Cfg = tmw_pkg::TmwCfgDefault
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic           [   InstW-1:0] instance_id_i,
  input  router_events_t [NumTiles-1:0] router_events_i,
  input  ni_events_t     [NumTiles-1:0] ini_events_i,
  input  ni_events_t     [NumTiles-1:0] tgt_events_i,
  input  offset_t                       rd_offset_i,      // setup phase, decoded at once
  output logic                          rd_hit_o,
  output word_t                         rd_data_o,
  input  logic                          wr_valid_i,       // access phase of a mapped write
  input  offset_t                       wr_offset_i,
  input  word_t                         wr_data_i,
  input  strb_t                         wr_strb_i,
  output logic                          irq_fault_o,
  output logic                          irq_corr_o
);

  localparam int unsigned PopW = 128;
  localparam int unsigned PopLevels = $clog2(PopW);
  localparam int unsigned SourceW = CorrectedW;  // events of one kind from one source and cycle
  localparam int unsigned NiSourceW = NiSlverrMoreW + 1;  // flag, second bit and slverr_more
  localparam int unsigned NiLevels = $clog2(NumTiles);
  localparam int unsigned IncW = (SourceW + PopLevels > NiSourceW + NiLevels) ? SourceW + PopLevels
      : NiSourceW + NiLevels;
  localparam int unsigned SumSlots = 32;
  localparam int unsigned SumLevels = $clog2(SumSlots);
  localparam int unsigned UncorrIncW = IncW + SumLevels;
  localparam int unsigned ThresholdW = $bits(Cfg.limits.corr_irq_threshold);
  localparam int unsigned FirstIniCounter = NumRouterEvents;
  localparam int unsigned FirstTgtCounter = NumRouterEvents + NumNiEvents;

  // Record slots of one tile, lowest first: router events in code order and
  // port order, then the initiator NI and the target NI in code order
  localparam int unsigned NiFaultSlots = 7;
  localparam int unsigned RouterSlots = 4 * NumDirs + NumPorts + 1;
  localparam int unsigned TileSlots = RouterSlots + 2 * NiFaultSlots;
  localparam int unsigned FieldsW = $bits(unit_e) + $bits(port_e) + CodeW;

  typedef logic [IncW-1:0] inc_t;
  typedef logic [CounterW-1:0] counter_t;
  typedef logic [TotalW-1:0] total_t;
  typedef logic [NumFaultCauses-1:0] causes_t;
  typedef logic [SourceW-1:0] source_count_t;
  typedef source_count_t [NumRouterEvents-1:0][NumPorts-1:0] router_counts_t;
  typedef logic [NiSourceW-1:0] ni_count_t;
  typedef ni_count_t [NumNiEvents-1:0] ni_counts_t;
  typedef logic [NumNiEvents-1:0] ni_flags_t;

  if (NumTiles * NumPorts > PopW || NumCounters > SumSlots || NumTiles != (1 << NiLevels)
      || NumRouterEvents > (1 << CounterSlotW) || NumNiEvents > (1 << CounterSlotW)
      || WordEventW > SourceW) begin : g_bad_cfg
    $error("error manager counts at most %0d event sources of one kind", PopW);
  end

  // EVENT TABLES
  // Interrupt cause of each event, CauseNone for events that are only counted
  localparam int unsigned RouterCause[NumRouterEvents] = '{
      CauseNone,  // corrected
      CauseUe,  // uncorrectable
      CauseUe,  // hb_missed
      CauseUe,  // head_swallowed
      CauseDead,  // port_died
      CauseDrop,  // drained
      CauseUnreachable  // unreachable
  };
  localparam int unsigned NiCause[NumNiEvents] = '{
      CauseTimeout,  // timeout
      CauseNone,  // resend
      CauseSlverr,  // slverr
      CauseNone,  // decerr
      CauseNone,  // nack
      CauseDrop,  // crc_drop
      CauseDrop,  // stale_drop
      CauseNone,  // dup_drop
      CauseUnreachable,  // unreachable
      CauseSlverr,  // non_idempotent
      CauseSlave,  // unexpected_rsp
      CauseNone  // late_drop
  };
  localparam ni_event_e NiFaultCode[NiFaultSlots] = '{
      NiTimeout,
      NiSlverr,
      NiCrcDrop,
      NiStaleDrop,
      NiUnreachable,
      NiNonIdempotent,
      NiUnexpectedRsp
  };

  function automatic inc_t add_sources(source_count_t [PopW-1:0] counts);
    inc_t partial[PopW];
    for (int i = 0; i < PopW; i++) partial[i] = inc_t'(counts[i]);
    // Pairwise, so the sum is a balanced tree
    for (int level = 0; level < PopLevels; level++) begin
      for (int i = 0; i < (PopW >> (level + 1)); i++) begin
        partial[i] = partial[2*i] + partial[2*i+1];
      end
    end
    return partial[0];
  endfunction

  function automatic inc_t add_tiles(ni_count_t [NumTiles-1:0] counts);
    inc_t partial[NumTiles];
    for (int i = 0; i < NumTiles; i++) partial[i] = inc_t'(counts[i]);
    for (int level = 0; level < NiLevels; level++) begin
      for (int i = 0; i < (NumTiles >> (level + 1)); i++) begin
        partial[i] = partial[2*i] + partial[2*i+1];
      end
    end
    return partial[0];
  endfunction

  function automatic logic [UncorrIncW-1:0] add_all(inc_t [SumSlots-1:0] values);
    logic [UncorrIncW-1:0] partial[SumSlots];
    for (int i = 0; i < SumSlots; i++) partial[i] = UncorrIncW'(values[i]);
    for (int level = 0; level < SumLevels; level++) begin
      for (int i = 0; i < (SumSlots >> (level + 1)); i++) begin
        partial[i] = partial[2*i] + partial[2*i+1];
      end
    end
    return partial[0];
  endfunction

  // INPUT REGISTERS
  // Event counts in code order, with the sequence number and address of each NI
  router_counts_t [NumTiles-1:0]            router_counts;
  ni_flags_t      [NumTiles-1:0]            ini_first;
  ni_flags_t      [NumTiles-1:0]            tgt_first;
  ni_counts_t     [NumTiles-1:0]            ini_counts;
  ni_counts_t     [NumTiles-1:0]            tgt_counts;
  router_counts_t [NumTiles-1:0]            router_q;
  ni_counts_t     [NumTiles-1:0]            ini_q;
  ni_counts_t     [NumTiles-1:0]            tgt_q;
  logic           [NumTiles-1:0][ SeqW-1:0] ini_seq_q;
  logic           [NumTiles-1:0][AddrW-1:0] ini_addr_q;
  logic           [NumTiles-1:0][ SeqW-1:0] tgt_seq_q;
  logic           [NumTiles-1:0][AddrW-1:0] tgt_addr_q;

  // Reads the flags alone, seq and addr are taken apart
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ni_flags_t first_flags(ni_events_t events);
    return {
      events.late_drop,
      events.unexpected_rsp,
      events.non_idempotent,
      events.unreachable,
      events.dup_drop,
      events.stale_drop,
      events.crc_drop,
      events.nack,
      events.decerr,
      events.slverr,
      events.resend,
      events.timeout
    };
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar t = 0; t < NumTiles; t++) begin : g_counts
    always_comb begin
      router_counts[t] = '0;
      for (int d = 0; d < NumDirs; d++) begin
        router_counts[t][EvCorrected][d] = SourceW'(router_events_i[t].corrected[d]);
        router_counts[t][EvUncorrectable][d] = SourceW'(router_events_i[t].uncorrectable[d]);
        router_counts[t][EvHbMissed][d] = SourceW'(router_events_i[t].hb_missed[d]);
        router_counts[t][EvHeadSwallowed][d] = SourceW'(router_events_i[t].head_swallowed[d]);
        router_counts[t][EvPortDied][d] = SourceW'(router_events_i[t].port_died[d]);
      end
      for (int p = 0; p < NumPorts; p++) begin
        router_counts[t][EvDrained][p] = SourceW'(router_events_i[t].drained[p]);
      end
      router_counts[t][EvUnreachable][0] = SourceW'(router_events_i[t].unreachable);
    end

    assign ini_first[t] = first_flags(ini_events_i[t]);
    assign tgt_first[t] = first_flags(tgt_events_i[t]);

    // SLVERR adds its further events to the flag and the second bit
    for (genvar e = 0; e < NumNiEvents; e++) begin : g_ni_kind
      localparam logic HasMore = e == int'(NiSlverr);
      assign ini_counts[t][e] = NiSourceW'(ini_first[t][e]) + NiSourceW'(ini_events_i[t].second[e])
          + (HasMore ? NiSourceW'(ini_events_i[t].slverr_more) : '0);
      assign tgt_counts[t][e] = NiSourceW'(tgt_first[t][e]) + NiSourceW'(tgt_events_i[t].second[e])
          + (HasMore ? NiSourceW'(tgt_events_i[t].slverr_more) : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      router_q <= '0;
      ini_q <= '0;
      tgt_q <= '0;
      ini_seq_q <= '0;
      ini_addr_q <= '0;
      tgt_seq_q <= '0;
      tgt_addr_q <= '0;
    end else begin
      router_q <= router_counts;
      ini_q <= ini_counts;
      tgt_q <= tgt_counts;
      // Read only with an event of the same cycle, so loaded only with one
      for (int t = 0; t < NumTiles; t++) begin
        if (|ini_first[t]) begin
          ini_seq_q[t]  <= ini_events_i[t].seq;
          ini_addr_q[t] <= ini_events_i[t].addr;
        end
        if (|tgt_first[t]) begin
          tgt_seq_q[t]  <= tgt_events_i[t].seq;
          tgt_addr_q[t] <= tgt_events_i[t].addr;
        end
      end
    end
  end

  // EVENT COUNTS
  inc_t    [NumCounters-1:0] count_d;
  inc_t    [NumCounters-1:0] count_q;
  inc_t    [   SumSlots-1:0] fault_count;
  causes_t [NumCounters-1:0] counter_causes;

  for (genvar k = 0; k < NumCounters; k++) begin : g_count
    localparam int unsigned Cause = (k < NumRouterEvents) ? RouterCause[k%NumRouterEvents]
        : NiCause[(k - NumRouterEvents) % NumNiEvents];
    if (k < NumRouterEvents) begin : g_router
      source_count_t [PopW-1:0] sources;

      always_comb begin
        sources = '0;
        for (int t = 0; t < NumTiles; t++) begin
          for (int p = 0; p < NumPorts; p++) begin
            sources[t*NumPorts+p] = router_q[t][k%NumRouterEvents][p];
          end
        end
      end

      assign count_d[k] = add_sources(sources);
    end else begin : g_ni
      ni_count_t [NumTiles-1:0] sources;

      always_comb begin
        for (int t = 0; t < NumTiles; t++) begin
          sources[t] = (k < FirstTgtCounter) ? ini_q[t][(k-FirstIniCounter)%NumNiEvents]
              : tgt_q[t][(k-FirstTgtCounter)%NumNiEvents];
        end
      end

      assign count_d[k] = add_tiles(sources);
    end

    if (Cause == CauseNone) begin : g_info
      assign fault_count[k] = '0;
      assign counter_causes[k] = '0;
    end else begin : g_fault
      assign fault_count[k] = count_q[k];
      assign counter_causes[k] = causes_t'(count_q[k] != '0) << Cause;
    end
  end

  for (genvar k = NumCounters; k < SumSlots; k++) begin : g_spare
    assign fault_count[k] = '0;
  end

  // FIRST-ERROR CANDIDATE
  // Lowest tile first, then router, initiator NI, target NI, then the lowest
  // code and the lowest port. Each level takes the lowest set bit.
  logic        [NumTiles-1:0] tile_valid;
  err_record_t [NumTiles-1:0] tile_record;
  logic        [NumTiles-1:0] tile_first;
  logic                       cand_valid_d;
  err_record_t                cand_d;

  for (genvar t = 0; t < NumTiles; t++) begin : g_tile_pick
    logic [TileSlots-1:0] slots;
    logic [TileSlots-1:0] first;
    logic [TileSlots-1:0][FieldsW-1:0] slot_fields;
    unit_e unit;
    port_e port;
    logic [CodeW-1:0] code;

    for (genvar d = 0; d < NumDirs; d++) begin : g_dir
      assign slots[d] = router_q[t][EvUncorrectable][d] != '0;
      assign slots[NumDirs+d] = router_q[t][EvHbMissed][d] != '0;
      assign slots[2*NumDirs+d] = router_q[t][EvHeadSwallowed][d] != '0;
      assign slots[3*NumDirs+d] = router_q[t][EvPortDied][d] != '0;
    end
    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      assign slots[4*NumDirs+p] = router_q[t][EvDrained][p] != '0;
    end
    assign slots[RouterSlots-1] = router_q[t][EvUnreachable][0] != '0;

    for (genvar s = 0; s < NiFaultSlots; s++) begin : g_ni_slot
      assign slots[RouterSlots+s] = ini_q[t][NiFaultCode[s]] != '0;
      assign slots[RouterSlots+NiFaultSlots+s] = tgt_q[t][NiFaultCode[s]] != '0;
    end

    assign first = slots & (~slots + 1'b1);
    assign tile_valid[t] = |slots;

    for (genvar s = 0; s < TileSlots; s++) begin : g_slot
      localparam unit_e SlotUnit = (s < RouterSlots) ? UnitRouter
          : (s < RouterSlots + NiFaultSlots) ? UnitIni : UnitTgt;
      localparam int unsigned SlotPort = (s < 4 * NumDirs) ? s % NumDirs
          : (s < 4 * NumDirs + NumPorts) ? s - 4 * NumDirs : (s < RouterSlots) ? int'(PortL) : 0;
      localparam int unsigned SlotCode = (s < 4 * NumDirs) ? int'(EvUncorrectable) + s / NumDirs
          : (s < 4 * NumDirs + NumPorts) ? int'(EvDrained) : (s < RouterSlots) ? int'(EvUnreachable)
          : int'(NiFaultCode[(s-RouterSlots)%NiFaultSlots]);

      assign slot_fields[s] = first[s] ? {SlotUnit, port_e'(SlotPort), CodeW'(SlotCode)} : '0;
    end

    always_comb begin
      logic [FieldsW-1:0] fields;
      fields = '0;
      for (int s = 0; s < TileSlots; s++) fields = fields | slot_fields[s];
      {unit, port, code} = fields;
    end

    always_comb begin
      tile_record[t] = '0;
      tile_record[t].tile = tile_t'(t);
      tile_record[t].unit = unit;
      tile_record[t].port = port;
      tile_record[t].code = code;
      if (unit == UnitIni) begin
        tile_record[t].seq  = ini_seq_q[t];
        tile_record[t].addr = ini_addr_q[t];
      end else if (unit == UnitTgt) begin
        tile_record[t].seq  = tgt_seq_q[t];
        tile_record[t].addr = tgt_addr_q[t];
      end
    end
  end

  assign tile_first   = tile_valid & (~tile_valid + 1'b1);
  assign cand_valid_d = |tile_valid;

  always_comb begin
    cand_d = '0;
    for (int t = 0; t < NumTiles; t++) begin
      if (tile_first[t]) cand_d = cand_d | tile_record[t];
    end
  end

  logic        cand_valid_q;
  err_record_t cand_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q      <= '0;
      cand_valid_q <= 1'b0;
      cand_q       <= '0;
    end else begin
      count_q      <= count_d;
      cand_valid_q <= cand_valid_d;
      cand_q       <= cand_d;
    end
  end

  // WRITE DECODE
  logic write_first;
  logic write_corr_total;
  logic write_uncorr_total;
  logic write_threshold;
  logic write_status;
  logic write_enable;
  logic [NumCounters-1:0] write_counter;

  // One-hot counter select of an offset, zero when no counter is there
  function automatic logic [NumCounters-1:0] counter_select(offset_t offset);
    logic [ NumCounters-1:0] select;
    logic [CounterSlotW-1:0] slot;
    slot   = offset[CounterSlotW-1:0];
    select = '0;
    for (int k = 0; k < NumRouterEvents; k++) begin
      select[k] = offset[OffsetW-1:CounterSlotW] == GroupRouterCounters && int'(slot) == k;
    end
    for (int e = 0; e < NumNiEvents; e++) begin
      select[FirstIniCounter+e] = offset[OffsetW-1:CounterSlotW] == GroupIniCounters
          && int'(slot) == e;
      select[FirstTgtCounter+e] = offset[OffsetW-1:CounterSlotW] == GroupTgtCounters
          && int'(slot) == e;
    end
    return select;
  endfunction

  always_comb begin
    write_first = wr_valid_i && wr_offset_i == OffErrFirst;
    write_corr_total = wr_valid_i && wr_offset_i == OffCorrTotal;
    write_uncorr_total = wr_valid_i && wr_offset_i == OffUncorrTotal;
    write_threshold = wr_valid_i && wr_offset_i == OffCorrIrqThreshold;
    write_status = wr_valid_i && wr_offset_i == OffIrqStatus;
    write_enable = wr_valid_i && wr_offset_i == OffIrqEnable;
    write_counter = wr_valid_i ? counter_select(wr_offset_i) : '0;
  end

  // PER-SOURCE COUNTERS
  // A written value replaces the old one and the events of the same cycle are
  // added to it, so no event is lost to a write.
  counter_t [NumCounters-1:0] counter_d;
  counter_t [NumCounters-1:0] counter_q;
  causes_t                    cause_set;
  logic     [ UncorrIncW-1:0] uncorr_inc_d;

  function automatic counter_t add_counter(counter_t value, inc_t inc);
    logic [CounterW:0] sum;
    sum = {1'b0, value} + (CounterW + 1)'(inc);
    return sum[CounterW] ? '1 : sum[CounterW-1:0];
  endfunction

  // The strobe merge is formed once, on the counter that the offset names, so
  // the strobe drives one merge here and the totals' merges, not one a counter.
  counter_t addressed;
  counter_t addressed_merged;

  always_comb begin
    logic [NumCounters-1:0] named;
    named = counter_select(wr_offset_i);
    addressed = '0;
    for (int k = 0; k < NumCounters; k++) begin
      if (named[k]) addressed = addressed | counter_q[k];
    end
  end

  assign addressed_merged = CounterW'(apply_strobe(word_t'(addressed), wr_data_i, wr_strb_i));

  // Both sums are formed, so the address decode only selects between them
  always_comb begin
    cause_set = '0;
    for (int k = 0; k < NumCounters; k++) begin
      counter_t kept;
      counter_t written;
      kept = add_counter(counter_q[k], count_q[k]);
      written = add_counter(addressed_merged, count_q[k]);
      counter_d[k] = write_counter[k] ? written : kept;
      cause_set = cause_set | counter_causes[k];
    end
  end

  assign uncorr_inc_d = add_all(fault_count);

  // TOTALS
  logic   [UncorrIncW-1:0] uncorr_inc_q;
  inc_t                    corr_inc_q;
  total_t                  corr_total_q;
  total_t                  uncorr_total_q;
  total_t                  corr_total_d;
  total_t                  uncorr_total_d;

  function automatic total_t add_saturating(total_t value, logic [UncorrIncW-1:0] inc);
    logic [TotalW:0] sum;
    sum = {1'b0, value} + (TotalW + 1)'(inc);
    return sum[TotalW] ? '1 : sum[TotalW-1:0];
  endfunction

  // The sums with and without a write are both formed, so the address decode
  // only selects between them and stays off the adder.
  always_comb begin
    total_t corr_kept;
    total_t corr_written;
    total_t uncorr_kept;
    total_t uncorr_written;
    corr_kept = add_saturating(corr_total_q, UncorrIncW'(corr_inc_q));
    corr_written = add_saturating(apply_strobe(corr_total_q, wr_data_i, wr_strb_i),
        UncorrIncW'(corr_inc_q));
    uncorr_kept = add_saturating(uncorr_total_q, uncorr_inc_q);
    uncorr_written = add_saturating(apply_strobe(uncorr_total_q, wr_data_i, wr_strb_i),
        uncorr_inc_q);
    corr_total_d = write_corr_total ? corr_written : corr_kept;
    uncorr_total_d = write_uncorr_total ? uncorr_written : uncorr_kept;
  end

  // FIRST-ERROR CAPTURE
  // A record is held until software clears VALID. A clear and a new error in
  // the same cycle leave the new error captured.
  logic        first_valid_q;
  logic        overflow_q;
  err_record_t first_q;
  logic        first_valid_d;
  logic        overflow_d;
  err_record_t first_d;
  logic        clear_valid;
  logic        clear_overflow;
  logic        held;

  assign clear_valid = write_first && wr_strb_i[0] && wr_data_i[0];
  assign clear_overflow = write_first && wr_strb_i[0] && wr_data_i[1];
  assign held = first_valid_q && !clear_valid;
  assign first_valid_d = held || cand_valid_q;
  assign overflow_d = (overflow_q && !clear_overflow)
      || (cand_valid_q && (held || uncorr_inc_d > UncorrIncW'(1)));

  always_comb begin
    first_d = '0;
    if (held) begin
      first_d = first_q;
    end else if (cand_valid_q) begin
      first_d = cand_q;
      first_d.instance_id = instance_id_i;
    end
  end

  // INTERRUPTS
  // CORR is set when the correctable total becomes greater than the
  // threshold, by an event or by a write of either register.
  logic    [ThresholdW-1:0] threshold_q;
  logic    [ThresholdW-1:0] threshold_d;
  causes_t                  fault_status_q;
  causes_t                  fault_status_d;
  causes_t                  fault_enable_q;
  causes_t                  fault_enable_d;
  logic                     corr_status_q;
  logic                     corr_status_d;
  logic                     corr_enable_q;
  logic                     corr_enable_d;
  logic                     above_q;
  logic                     above;
  logic                     irq_fault_q;
  logic                     irq_corr_q;
  word_t                    status_clear;
  word_t                    enable_word;

  assign above = corr_total_q > TotalW'(threshold_q);
  assign status_clear = write_status ? apply_strobe('0, wr_data_i, wr_strb_i) : '0;
  assign fault_status_d = (fault_status_q & ~status_clear[NumFaultCauses-1:0]) | cause_set;
  assign corr_status_d = (corr_status_q && !status_clear[CorrIrqBit]) || (above && !above_q);

  always_comb begin
    word_t merged;
    merged = apply_strobe(enable_word, wr_data_i, wr_strb_i);
    fault_enable_d = write_enable ? merged[NumFaultCauses-1:0] : fault_enable_q;
    corr_enable_d = write_enable ? merged[CorrIrqBit] : corr_enable_q;
    merged = apply_strobe(word_t'(threshold_q), wr_data_i, wr_strb_i);
    threshold_d = write_threshold ? merged[ThresholdW-1:0] : threshold_q;
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
      uncorr_inc_q <= '0;
      corr_inc_q <= '0;
      corr_total_q <= '0;
      uncorr_total_q <= '0;
      first_valid_q <= 1'b0;
      overflow_q <= 1'b0;
      first_q <= '0;
      threshold_q <= Cfg.limits.corr_irq_threshold;
      fault_status_q <= '0;
      fault_enable_q <= '1;
      corr_status_q <= 1'b0;
      corr_enable_q <= 1'b1;
      above_q <= 1'b0;
      irq_fault_q <= 1'b0;
      irq_corr_q <= 1'b0;
    end else begin
      counter_q <= counter_d;
      uncorr_inc_q <= uncorr_inc_d;
      corr_inc_q <= count_q[EvCorrected];
      corr_total_q <= corr_total_d;
      uncorr_total_q <= uncorr_total_d;
      first_valid_q <= first_valid_d;
      overflow_q <= overflow_d;
      first_q <= first_d;
      threshold_q <= threshold_d;
      fault_status_q <= fault_status_d;
      fault_enable_q <= fault_enable_d;
      corr_status_q <= corr_status_d;
      corr_enable_q <= corr_enable_d;
      above_q <= above;
      irq_fault_q <= |(fault_status_d & fault_enable_d);
      irq_corr_q <= corr_status_d && corr_enable_d;
    end
  end

  assign irq_fault_o = irq_fault_q;
  assign irq_corr_o = irq_corr_q;

  // READ
  assign enable_word = word_t'({
    corr_enable_q, {(CorrIrqBit - NumFaultCauses) {1'b0}}, fault_enable_q
  });

  always_comb begin
    logic [NumCounters-1:0] read_counter;
    read_counter = counter_select(rd_offset_i);
    rd_hit_o = 1'b1;
    rd_data_o = '0;
    case (rd_offset_i)
      OffErrFirst: begin
        rd_data_o[0] = first_valid_q;
        rd_data_o[1] = overflow_q;
        rd_data_o[5:4] = first_q.instance_id;
        rd_data_o[9:8] = first_q.unit;
        rd_data_o[15:12] = first_q.tile;
        rd_data_o[18:16] = first_q.port;
        rd_data_o[27:24] = first_q.code;
      end
      OffErrFirstSeq: rd_data_o = word_t'(first_q.seq);
      OffErrFirstAddrLo: rd_data_o = first_q.addr[31:0];
      OffErrFirstAddrHi: rd_data_o = word_t'(first_q.addr[AddrW-1:32]);
      OffCorrTotal: rd_data_o = corr_total_q;
      OffUncorrTotal: rd_data_o = uncorr_total_q;
      OffCorrIrqThreshold: rd_data_o = word_t'(threshold_q);
      OffIrqStatus: begin
        rd_data_o[NumFaultCauses-1:0] = fault_status_q;
        rd_data_o[CorrIrqBit] = corr_status_q;
      end
      OffIrqEnable: rd_data_o = enable_word;
      default: begin
        rd_hit_o = |read_counter;
        for (int k = 0; k < NumCounters; k++) begin
          if (read_counter[k]) rd_data_o = rd_data_o | word_t'(counter_q[k]);
        end
      end
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  for (genvar t = 0; t < NumTiles; t++) begin : g_input_assert
    a_ini_second_with_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ini_events_i[t].second & ~ini_first[t]) == '0);
    a_tgt_second_with_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tgt_events_i[t].second & ~tgt_first[t]) == '0);
  end

  a_candidate_matches_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_valid_q == (uncorr_inc_d != '0));

  a_record_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_valid_q && !clear_valid |=> first_valid_q && $stable(first_q));

  a_empty_record_is_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !first_valid_q |-> first_q == '0);

  a_irq_fault_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    irq_fault_o == |(fault_status_q & fault_enable_q));

  a_irq_corr_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    irq_corr_o == (corr_status_q && corr_enable_q));

  a_corr_total_rises :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !write_corr_total |=> corr_total_q >= $past(corr_total_q));

  a_uncorr_total_rises :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !write_uncorr_total |=> uncorr_total_q >= $past(uncorr_total_q));

  for (genvar k = 0; k < NumCounters; k++) begin : g_counter_assert
    a_counter_rises :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !write_counter[k] |=> counter_q[k] >= $past(counter_q[k]));
  end

  a_write_mapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i |-> write_first || write_corr_total || write_uncorr_total || write_threshold
        || write_status || write_enable || write_counter != '0
        || wr_offset_i inside {OffErrFirstSeq, OffErrFirstAddrLo, OffErrFirstAddrHi});
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
