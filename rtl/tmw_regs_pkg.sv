// Register map constants and error record types of the register block.
package tmw_regs_pkg;
  import tmw_pkg::*;

  // APB
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ApbStrbW = ApbDataW / 8;
  localparam int unsigned WordAddrW = ApbAddrW - 2;  // byte address without its two low bits
  localparam int unsigned BlockW = 4;
  localparam int unsigned OffsetW = WordAddrW - BlockW;  // word offset inside a block

  typedef logic [ApbDataW-1:0] word_t;
  typedef logic [ApbStrbW-1:0] strb_t;
  typedef logic [WordAddrW-1:0] word_addr_t;
  typedef logic [OffsetW-1:0] offset_t;

  // BLOCKS
  localparam logic [BlockW-1:0] BlockGlobal = 4'h0;
  localparam logic [BlockW-1:0] BlockRouter = 4'h1;
  localparam logic [BlockW-1:0] BlockNi = 4'h2;
  localparam logic [BlockW-1:0] BlockErr = 4'h3;

  // GLOBAL REGISTERS
  // Word offsets inside the global block
  localparam offset_t OffId = 10'h000;
  localparam offset_t OffVersion = 10'h001;
  localparam offset_t OffInstance = 10'h002;
  localparam offset_t OffFaultCtrl = 10'h004;
  localparam offset_t OffRestore = 10'h005;
  localparam offset_t OffLifetime = 10'h006;
  localparam offset_t OffLinkKillH = 10'h008;
  localparam offset_t OffLinkKillV = 10'h009;
  localparam offset_t OffRouterKill = 10'h00A;

  localparam word_t IdValue = 32'h544D_574E;  // "TMWN"

  // LIFETIME fields
  localparam int unsigned LifetimeLsb = 0;
  localparam int unsigned AllowanceLsb = 16;
  localparam logic [7:0] VersionMajor = 8'd1;
  localparam logic [7:0] VersionMinor = 8'd0;

  // PER-ROUTER AND PER-TILE REGISTERS
  // Each router and each tile has four words. The word offset is
  // {index, register}, and the bits above the index must be zero.
  localparam int unsigned UnitRegW = 2;
  localparam int unsigned UnitIndexW = 4;
  localparam int unsigned MaxUnits = 1 << UnitIndexW;

  localparam logic [UnitRegW-1:0] RegRouterStatus = 2'd0;
  localparam logic [UnitRegW-1:0] RegRouterReason = 2'd1;
  localparam logic [UnitRegW-1:0] RegRouterDomain = 2'd2;

  localparam logic [UnitRegW-1:0] RegNiCtrl = 2'd0;
  localparam logic [UnitRegW-1:0] RegNiQosMap = 2'd1;
  localparam logic [UnitRegW-1:0] RegNiBucket = 2'd2;
  localparam logic [UnitRegW-1:0] RegNiLimits = 2'd3;

  // ERROR MANAGER REGISTERS
  localparam offset_t OffErrFirst = 10'h000;
  localparam offset_t OffErrFirstSeq = 10'h001;
  localparam offset_t OffErrFirstAddrLo = 10'h002;
  localparam offset_t OffErrFirstAddrHi = 10'h003;
  localparam offset_t OffCorrTotal = 10'h004;
  localparam offset_t OffUncorrTotal = 10'h005;
  localparam offset_t OffCorrIrqThreshold = 10'h006;
  localparam offset_t OffIrqStatus = 10'h008;
  localparam offset_t OffIrqEnable = 10'h009;

  // Counter groups at byte offsets 0x100, 0x140 and 0x180 of the block
  localparam int unsigned CounterSlotW = 4;
  localparam logic [OffsetW-CounterSlotW-1:0] GroupRouterCounters = 6'h04;
  localparam logic [OffsetW-CounterSlotW-1:0] GroupIniCounters = 6'h05;
  localparam logic [OffsetW-CounterSlotW-1:0] GroupTgtCounters = 6'h06;

  // EVENTS
  // The code of an event is its counter slot inside its unit's group. The NI
  // codes (ni_event_e) are in tmw_pkg, because the NIs index by them.
  localparam int unsigned NumRouterEvents = 7;
  localparam int unsigned NumNiEvents = NiEventKinds;
  localparam int unsigned NumCounters = NumRouterEvents + 2 * NumNiEvents;
  localparam int unsigned CodeW = 4;
  localparam int unsigned CounterW = 16;
  localparam int unsigned TotalW = 32;

  typedef enum logic [CodeW-1:0] {
    EvCorrected     = 4'd0,
    EvUncorrectable = 4'd1,
    EvHbMissed      = 4'd2,
    EvHeadSwallowed = 4'd3,
    EvPortDied      = 4'd4,
    EvDrained       = 4'd5,
    EvUnreachable   = 4'd6
  } router_event_e;

  typedef enum logic [1:0] {
    UnitRouter = 2'd0,
    UnitIni    = 2'd1,
    UnitTgt    = 2'd2
  } unit_e;

  // INTERRUPT CAUSES
  // Bit positions in the status and enable registers
  localparam int unsigned NumFaultCauses = 7;
  localparam int unsigned CauseUe = 0;
  localparam int unsigned CauseDead = 1;
  localparam int unsigned CauseTimeout = 2;
  localparam int unsigned CauseSlverr = 3;
  localparam int unsigned CauseUnreachable = 4;
  localparam int unsigned CauseDrop = 5;
  localparam int unsigned CauseSlave = 6;  // slave protocol error
  localparam int unsigned CorrIrqBit = 8;
  localparam int unsigned CauseNone = NumFaultCauses;

  // FIRST-ERROR RECORD
  typedef struct packed {
    logic [InstW-1:0] instance_id;
    unit_e            unit;
    tile_t            tile;
    port_e            port;
    logic [CodeW-1:0] code;
    logic [SeqW-1:0]  seq;
    logic [AddrW-1:0] addr;
  } err_record_t;

  // Merge of a written word into the old value under the byte strobes
  function automatic word_t apply_strobe(word_t old_value, word_t data, strb_t strb);
    word_t merged;
    for (int b = 0; b < ApbStrbW; b++) begin
      merged[8*b+:8] = strb[b] ? data[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

endpackage
