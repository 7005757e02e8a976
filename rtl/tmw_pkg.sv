// Shared constants, types and the one configuration struct of the fabric.
package tmw_pkg;

  // MESH
  localparam int unsigned MeshX = 4;
  localparam int unsigned MeshY = 4;
  localparam int unsigned NumTiles = MeshX * MeshY;
  localparam int unsigned TileW = $clog2(NumTiles);
  localparam int unsigned CoordW = 2;
  localparam int unsigned DrW = 2;  // holds the largest distance to an edge

  // PORTS, VCS, QOS
  localparam int unsigned NumDirs = 4;
  localparam int unsigned NumPorts = 5;
  localparam int unsigned NumVcs = 4;
  localparam int unsigned VcW = 2;
  localparam int unsigned VcDepth = 6;
  localparam int unsigned CreditW = $clog2(VcDepth + 1);
  localparam int unsigned NumQos = 4;
  localparam int unsigned QosW = 2;

  typedef enum logic [2:0] {
    PortN = 3'd0,
    PortE = 3'd1,
    PortS = 3'd2,
    PortW = 3'd3,
    PortL = 3'd4
  } port_e;

  typedef struct packed {
    logic [CoordW-1:0] y;
    logic [CoordW-1:0] x;
  } coord_t;

  typedef logic [TileW-1:0] tile_t;
  typedef logic [DrW-1:0] dr_t;
  typedef dr_t [NumDirs-1:0] dr_set_t;  // indexed by port_e N, E, S, W

  typedef enum logic {
    AlgXy = 1'b0,
    AlgYx = 1'b1
  } alg_e;

  // Encoding belongs to the route unit, every other unit carries it as is
  localparam int unsigned RouteStateW = 7;
  typedef logic [RouteStateW-1:0] route_state_t;
  localparam route_state_t RouteStateInit = '0;

  // VC index is {message class, routing class}
  typedef enum logic {
    MsgReq = 1'b0,
    MsgRsp = 1'b1
  } msg_class_e;

  localparam logic [VcW-1:0] VcReq0 = 2'd0;
  localparam logic [VcW-1:0] VcReq1 = 2'd1;
  localparam logic [VcW-1:0] VcRsp0 = 2'd2;
  localparam logic [VcW-1:0] VcRsp1 = 2'd3;

  // FLITS
  localparam int unsigned PayloadW = 128;
  localparam int unsigned CheckW = 32;
  localparam int unsigned FlitW = PayloadW + CheckW;
  localparam int unsigned StrbW = PayloadW / 8;
  localparam int unsigned MaxDataFlits = 4;  // 64-byte piece
  localparam int unsigned PieceBytes = 64;

  typedef enum logic [2:0] {
    FlitBody     = 3'd0,
    FlitHead     = 3'd1,
    FlitTail     = 3'd2,
    FlitHeadTail = 3'd3,
    FlitConfig   = 3'd4
  } flit_type_e;

  typedef struct packed {
    logic [CheckW-1:0]   check;  // CRC-32 on a head, strobes on write data
    logic [PayloadW-1:0] payload;
  } flit_t;

  // Per-hop control, carried beside the flit and protected by its own code
  typedef struct packed {
    logic           valid;
    logic [VcW-1:0] vc;
    flit_type_e     ftype;
    logic           poison;
    alg_e           alg;
    port_e          out_port;     // port the receiving router leaves by
    logic           unreachable;  // receiving router ejects the packet locally
    route_state_t   route_state;
  } ctrl_t;

  typedef struct packed {
    ctrl_t ctrl;
    flit_t flit;
  } flit_bus_t;

  typedef struct packed {
    ctrl_t ctrl;
    logic  heartbeat;
  } link_ctrl_t;

  typedef struct packed {
    logic           valid;
    logic [VcW-1:0] vc;
    logic           heartbeat;
  } link_credit_t;

  typedef struct packed {
    logic [DrW:0] count;
    logic         epoch;
  } cfg_flit_t;  // low bits of a config flit's payload

  // LINK CODES
  function automatic int unsigned secded_check_bits(int unsigned data_w);
    int unsigned r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  localparam int unsigned CtrlW = $bits(link_ctrl_t);
  localparam int unsigned CreditWordW = $bits(link_credit_t);
  localparam int unsigned MirrorW = $bits(dr_set_t);
  localparam int unsigned FlitCodeW = FlitW + secded_check_bits(FlitW);
  localparam int unsigned CtrlCodeW = CtrlW + secded_check_bits(CtrlW);
  localparam int unsigned CreditCodeW = CreditWordW + secded_check_bits(CreditWordW);
  localparam int unsigned MirrorCodeW = MirrorW + secded_check_bits(MirrorW);

  typedef struct packed {
    logic [CtrlCodeW-1:0] ctrl;
    logic [FlitCodeW-1:0] flit;
  } link_fwd_t;

  typedef logic [CreditCodeW-1:0] link_bwd_t;
  typedef logic [MirrorCodeW-1:0] link_mirror_t;

  // PACKET HEADER
  localparam int unsigned AddrW = 40;
  localparam int unsigned IdW = 4;
  localparam int unsigned SlaveIdW = TileW + IdW;
  localparam int unsigned SlotW = 5;
  localparam int unsigned NumSlots = 1 << SlotW;
  localparam int unsigned SeqW = 13;
  localparam int unsigned TickW = 16;
  localparam int unsigned TimeoutW = 11;
  localparam int unsigned WindowDepth = 32;
  localparam int unsigned BaseW = $clog2(WindowDepth);
  localparam int unsigned InstW = 2;

  typedef enum logic [2:0] {
    OpRead     = 3'd0,
    OpWrite    = 3'd1,
    OpReadRsp  = 3'd2,
    OpWriteRsp = 3'd3,
    OpNack     = 3'd4,
    OpSync     = 3'd5,
    OpSyncAck  = 3'd6
  } opcode_e;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExOkay = 2'b01,
    RespSlvErr = 2'b10,
    RespDecErr = 2'b11
  } axi_resp_e;

  typedef enum logic [1:0] {
    NackLost        = 2'd0,
    NackUnreachable = 2'd1,
    NackEarly       = 2'd2
  } nack_e;

  localparam int unsigned HeadUsedW = 1 + 2 * TileW + InstW + 3 + 2 + QosW + SlotW + SeqW + BaseW
      + 1 + 1 + TickW + IdW + AddrW + 8 + 3 + 2 + 1 + 4 + 3;
  localparam int unsigned HeadSpareW = PayloadW - HeadUsedW;

  // Every field is covered by the CRC; the per-hop fields ride in ctrl_t
  typedef struct packed {
    logic [HeadSpareW-1:0] spare;
    alg_e                  copy_alg;     // response and NACK: algorithm of the request copy answered
    tile_t                 dst;
    tile_t                 src;
    logic [InstW-1:0]      instance_id;
    opcode_e               opcode;
    logic [1:0]            status;       // axi_resp_e, or nack_e on a NACK
    logic [QosW-1:0]       qos;
    logic [SlotW-1:0]      tag;
    logic [SeqW-1:0]       seq;
    logic [BaseW-1:0]      base_offset;  // seq minus the oldest live seq to dst
    logic                  attempt;
    logic                  critical;
    logic [TickW-1:0]      send_tick;
    logic [IdW-1:0]        axi_id;
    logic [AddrW-1:0]      addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
  } head_t;

  // CONFIGURATION
  typedef enum logic [1:0] {
    Width64  = 2'd0,
    Width128 = 2'd1,
    Width256 = 2'd2
  } width_e;

  typedef struct packed {
    logic [7:0]          ue_threshold;     // uncorrectable flits before a port is dead
    logic [7:0]          hb_timeout;       // cycles without an accepted word
    logic [7:0]          age_threshold;    // cycles before a VC is raised to the top level
    logic [TimeoutW-1:0] ni_timeout;       // per-attempt timeout and packet lifetime, one for the fabric
    logic [TimeoutW-1:0] answer_allowance; // ticks kept back from the lifetime for the answer
    logic [15:0]         corr_irq_threshold;
    logic [5:0]          rd_outstanding;
    logic [5:0]          wr_outstanding;
    logic [7:0]          bucket_rate;      // flits per 256 cycles
    logic [7:0]          bucket_depth;     // flits
  } limits_t;

  typedef struct packed {
    int unsigned                            mesh_x;
    int unsigned                            mesh_y;
    int unsigned                            addr_w;
    int unsigned                            id_w;
    int unsigned                            seq_w;
    int unsigned                            tick_w;
    width_e [NumTiles-1:0]                  ini_width;
    width_e [NumTiles-1:0]                  tgt_width;
    logic [NumTiles-1:0][AddrW-1:0]         tgt_base;
    logic [NumTiles-1:0][AddrW-1:0]         tgt_mask;         // base and size are powers of two
    logic [NumTiles-1:0]                    tgt_non_idempotent;
    limits_t                                limits;
  } tmw_cfg_t;

  function automatic tmw_cfg_t default_cfg();
    tmw_cfg_t cfg;
    cfg.mesh_x = MeshX;
    cfg.mesh_y = MeshY;
    cfg.addr_w = AddrW;
    cfg.id_w   = IdW;
    cfg.seq_w  = SeqW;
    cfg.tick_w = TickW;
    for (int t = 0; t < NumTiles; t++) begin
      // 256-bit memories on (0,1), (3,1), (0,2), (3,2), 64-bit targets in the corners
      if (t == 4 || t == 7 || t == 8 || t == 11) begin
        cfg.tgt_width[t] = Width256;
      end else if (t == 0 || t == 3 || t == 12 || t == 15) begin
        cfg.tgt_width[t] = Width64;
      end else begin
        cfg.tgt_width[t] = Width128;
      end
      if (t < 4) begin
        cfg.ini_width[t] = Width64;
      end else if (t < 12) begin
        cfg.ini_width[t] = Width128;
      end else begin
        cfg.ini_width[t] = Width256;
      end
      // 4 GiB per target tile, above 64 GiB is unmapped
      cfg.tgt_base[t] = AddrW'(t) << 32;
      cfg.tgt_mask[t] = {{(AddrW - 32) {1'b1}}, 32'h0};
    end
    cfg.tgt_non_idempotent = '0;
    cfg.tgt_non_idempotent[5] = 1'b1;
    cfg.tgt_non_idempotent[10] = 1'b1;
    cfg.limits.ue_threshold = 8'd4;
    cfg.limits.hb_timeout = 8'd16;
    cfg.limits.age_threshold = 8'd64;
    cfg.limits.ni_timeout = TimeoutW'(1024);
    cfg.limits.answer_allowance = TimeoutW'(256);
    cfg.limits.corr_irq_threshold = 16'd16;
    cfg.limits.rd_outstanding = 6'd32;
    cfg.limits.wr_outstanding = 6'd32;
    cfg.limits.bucket_rate = 8'd255;
    cfg.limits.bucket_depth = 8'd64;
    return cfg;
  endfunction

  localparam tmw_cfg_t TmwCfgDefault = default_cfg();

  // ROUTER CONTROL AND STATUS
  typedef enum logic [2:0] {
    DeadNone     = 3'd0,
    DeadUe       = 3'd1,  // uncorrectable flit count reached the threshold
    DeadTimeout  = 3'd2,  // heartbeat timeout
    DeadFatal    = 3'd3,  // control or credit word lost, missed heartbeat, VC overrun
    DeadKill     = 3'd4,  // software kill of this port or of a neighbour router
    DeadNeighbor = 3'd5   // facing port of a killed neighbour
  } dead_reason_e;

  typedef struct packed {
    logic [7:0]   ue_threshold;
    logic [7:0]   hb_timeout;
    logic [7:0]   age_threshold;
    logic [NumDirs-1:0] kill_port;        // software kill of a link, one bit per direction
    logic [NumDirs-1:0] neighbor_killed;  // the router that way was killed
    logic         kill_router;
    logic         restore;          // one-cycle pulse, all routers in the same cycle
  } router_ctrl_t;

  typedef struct packed {
    logic [NumDirs-1:0]                 dead;
    dead_reason_e [NumDirs-1:0]         reason;
    dr_set_t                            dr;
    logic                               epoch;
    logic [NumPorts-1:0]                vcs_empty;
    logic                               router_dead;
  } router_status_t;

  // Front of one input VC, as the allocators see it
  typedef struct packed {
    logic            valid;
    logic            head;
    logic            tail;
    port_e           out_port;
    logic [VcW-1:0]  out_vc;
    logic            early;  // head may take class 1 at this hop
    logic [QosW-1:0] qos;
  } vc_front_t;

  typedef struct packed {
    logic      valid;
    cfg_flit_t cfg;
  } cfg_msg_t;

  // Events of one cycle, counted by the error manager. A link port can fix
  // four words in one cycle (control, flit, credit, mirror), lose two (flit,
  // mirror) and miss two heartbeats (control, credit), so those three are
  // counts and the rest are flags.
  localparam int unsigned CorrectedW = 3;
  localparam int unsigned WordEventW = 2;

  typedef struct packed {
    logic [NumDirs-1:0][CorrectedW-1:0] corrected;      // single-bit errors fixed
    logic [NumDirs-1:0][WordEventW-1:0] uncorrectable;  // double errors on flit or mirror
    logic [NumDirs-1:0][WordEventW-1:0] hb_missed;
    logic [NumDirs-1:0]                 head_swallowed;
    logic [NumDirs-1:0] port_died;
    logic [NumPorts-1:0] drained;      // flit discarded toward a dead port
    logic               unreachable;   // verdict taken at this router
  } router_events_t;

  // NETWORK INTERFACE CONTROL AND EVENTS
  localparam int unsigned AxQosLevels = 16;

  typedef struct packed {
    logic [TimeoutW-1:0]                  timeout;         // per attempt and lifetime, same at every NI
    logic [TimeoutW-1:0]                  allowance;       // answer allowance, below the timeout
    logic                                 force_critical;
    logic [AxQosLevels-1:0][QosW-1:0]     qos_map;         // AxQOS to fabric level
    logic [7:0]                           bucket_rate;     // flits per 256 cycles
    logic [7:0]                           bucket_depth;
    logic [5:0]                           rd_limit;
    logic [5:0]                           wr_limit;
  } ni_ctrl_t;

  // An NI raises most event kinds at most twice in one cycle. The count of
  // a kind is its flag plus its bit in second, which is indexed by event
  // code. The initiator NI can end every slot with SLVERR in one cycle, so
  // the count of SLVERR adds slverr_more.
  localparam int unsigned NiEventKinds = 12;
  localparam int unsigned NiSlverrMoreW = $clog2(NumSlots + 2);  // a slot each, two bursts ended at once

  typedef enum logic [3:0] {
    NiTimeout       = 4'd0,
    NiResend        = 4'd1,
    NiSlverr        = 4'd2,
    NiDecerr        = 4'd3,
    NiNack          = 4'd4,
    NiCrcDrop       = 4'd5,
    NiStaleDrop     = 4'd6,
    NiDupDrop       = 4'd7,
    NiUnreachable   = 4'd8,
    NiNonIdempotent = 4'd9,
    NiUnexpectedRsp = 4'd10,
    NiLateDrop      = 4'd11
  } ni_event_e;

  typedef struct packed {
    logic              timeout;        // an attempt timed out
    logic              resend;
    logic              slverr;         // a transaction ended in SLVERR made by the fabric
    logic              decerr;
    logic              nack;           // NACK received or sent
    logic              crc_drop;
    logic              stale_drop;     // expired, or a write copy whose entry never executed
    logic              dup_drop;       // second copy dropped
    logic              unreachable;    // unreachable verdict seen
    logic              non_idempotent; // resent read refused at a non-idempotent target
    logic              unexpected_rsp; // B or R beat from the slave with no request waiting
    logic              late_drop;      // copy of a finished sequence number, normal operation
    logic [NiEventKinds-1:0] second;   // a second event of the kind in this cycle
    logic [NiSlverrMoreW-1:0] slverr_more;  // SLVERR events past the first in this cycle
    logic [SeqW-1:0]   seq;            // of the first event this cycle
    logic [AddrW-1:0]  addr;
  } ni_events_t;

  // PORT GROUPS
  function automatic int unsigned count_width(width_e [NumTiles-1:0] widths, width_e w);
    int unsigned n = 0;
    for (int t = 0; t < NumTiles; t++) if (widths[t] == w) n++;
    return n;
  endfunction

  // Position of a tile's port inside the array of its width class
  function automatic int unsigned group_index(width_e [NumTiles-1:0] widths, int unsigned tile);
    int unsigned n = 0;
    for (int t = 0; t < NumTiles; t++) if (t < tile && widths[t] == widths[tile]) n++;
    return n;
  endfunction

  function automatic int unsigned at_least_one(int unsigned n);
    return (n == 0) ? 1 : n;
  endfunction

  // HELPERS
  function automatic coord_t tile_coord(tile_t tile);
    coord_t c;
    c.x = CoordW'(tile % MeshX);
    c.y = CoordW'(tile / MeshX);
    return c;
  endfunction

  function automatic tile_t coord_tile(coord_t c);
    return tile_t'(int'(c.y) * MeshX + int'(c.x));
  endfunction

  function automatic port_e opposite(port_e p);
    case (p)
      PortN:   return PortS;
      PortS:   return PortN;
      PortE:   return PortW;
      PortW:   return PortE;
      default: return PortL;
    endcase
  endfunction

  function automatic coord_t neighbor(coord_t c, port_e p);
    coord_t n = c;
    case (p)
      PortN:   n.y = c.y + 1'b1;
      PortS:   n.y = c.y - 1'b1;
      PortE:   n.x = c.x + 1'b1;
      PortW:   n.x = c.x - 1'b1;
      default: n = c;
    endcase
    return n;
  endfunction

  // Hops to the edge of a mesh of mesh_x by mesh_y routers inside the package's mesh
  function automatic dr_t mesh_edge_distance(coord_t c, port_e p, int unsigned mesh_x,
                                             int unsigned mesh_y);
    case (p)
      PortN:   return dr_t'(int'(mesh_y) - 1 - int'(c.y));
      PortS:   return dr_t'(c.y);
      PortE:   return dr_t'(int'(mesh_x) - 1 - int'(c.x));
      PortW:   return dr_t'(c.x);
      default: return '0;
    endcase
  endfunction

  // Reset value of a domain register: hops to the edge of the package's mesh
  function automatic dr_t edge_distance(coord_t c, port_e p);
    return mesh_edge_distance(c, p, MeshX, MeshY);
  endfunction

  function automatic logic is_head(flit_type_e t);
    return t == FlitHead || t == FlitHeadTail;
  endfunction

  function automatic logic is_tail(flit_type_e t);
    return t == FlitTail || t == FlitHeadTail;
  endfunction

  // Class 1 starts where a packet turns from a column into the west direction
  function automatic logic class_after(logic class_in, port_e in_port, port_e out_port);
    return class_in | ((in_port == PortN || in_port == PortS) && out_port == PortW);
  endfunction

endpackage
