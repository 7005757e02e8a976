// Proof harness of the per-ID queues with a sequence scoreboard for every ID.
module fv_id_queue #(
  parameter  int unsigned IdW = 2,
  parameter  int unsigned NumLanes = 2,
  parameter  int unsigned Depth = 4,
  parameter  bit          PushRegister = 1'b0,
  localparam int unsigned NumIds = 1 << IdW,
  localparam int unsigned LaneW = (NumLanes > 1) ? $clog2(NumLanes) : 1,
  localparam int unsigned CountW = $clog2(Depth + 1),
  localparam int unsigned SeqW = CountW + 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 push_i,
  input  logic [IdW-1:0]       push_id_i,
  input  logic [IdW-1:0]       head_id_i,
  input  logic                 pop_i,
  output logic                 full_o,
  output logic                 head_valid_o,
  output logic [LaneW-1:0]     head_lane_o,
  output logic                 empty_o
);

  // An entry carries its ID and its place in the push order of that ID
  typedef struct packed {
    logic [IdW-1:0]  id;
    logic [SeqW-1:0] seq;
  } entry_t;

  localparam bit DirectMap = (NumLanes == NumIds);

  // DESIGN
  logic   [ NumIds-1:0][SeqW-1:0] push_seq_q;  // next sequence number pushed per ID
  logic   [ NumIds-1:0][SeqW-1:0] pop_seq_q;   // oldest sequence number not popped per ID
  entry_t                         push_entry;
  entry_t                         head_data;
  logic   [NumLanes-1:0]          lane_valid;
  logic   [NumLanes-1:0][IdW-1:0] lane_id;

  assign push_entry.id  = push_id_i;
  assign push_entry.seq = push_seq_q[push_id_i];

  tmw_id_queue #(
    .IdW         (IdW),
    .NumLanes    (NumLanes),
    .Depth       (Depth),
    .data_t      (entry_t),
    .PushRegister(PushRegister)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (push_i),
    .push_id_i   (push_id_i),
    .push_data_i (push_entry),
    .full_o      (full_o),
    .head_id_i   (head_id_i),
    .head_valid_o(head_valid_o),
    .head_lane_o (head_lane_o),
    .head_data_o (head_data),
    .pop_i       (pop_i),
    .pop_lane_i  ('0),
    .lane_valid_o(lane_valid),
    .lane_id_o   (lane_id),
    .empty_o     (empty_o)
  );

  // SCOREBOARD
  logic [NumIds-1:0][SeqW-1:0] held;       // entries of each ID
  logic [  CountW:0]           held_total;
  logic [  CountW:0]           ids_live;   // IDs with an entry
  logic [NumIds-1:0]           id_in_lane;
  logic                        lanes_ok;   // every live ID in exactly one lane, no other lane valid
  logic                        staged_q;   // a push waits in the queue's register
  logic [       IdW-1:0]       staged_id_q;
  logic [  CountW:0]           taken;      // entries held, a staged one included
  logic [  CountW:0]           lanes_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_seq_q <= '0;
      pop_seq_q  <= '0;
    end else begin
      if (push_i) push_seq_q[push_id_i] <= push_seq_q[push_id_i] + 1'b1;
      if (pop_i) pop_seq_q[head_id_i] <= pop_seq_q[head_id_i] + 1'b1;
    end
  end

  // A staged push enters its lane one edge after push_i
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q    <= 1'b0;
      staged_id_q <= '0;
    end else begin
      staged_q    <= PushRegister && push_i;
      staged_id_q <= push_id_i;
    end
  end

  always_comb begin
    held_total = '0;
    ids_live = '0;
    for (int i = 0; i < NumIds; i++) begin
      held[i] = push_seq_q[i] - pop_seq_q[i] - SeqW'(staged_q && staged_id_q == IdW'(i));
      held_total += (CountW + 1)'(held[i]);
      ids_live += (CountW + 1)'(held[i] != '0);
    end
    taken = held_total + (CountW + 1)'(staged_q);
    lanes_free = (CountW + 1)'(NumLanes) - ids_live;
  end

  always_comb begin
    lanes_ok = 1'b1;
    id_in_lane = '0;
    for (int l = 0; l < NumLanes; l++) begin
      if (lane_valid[l]) begin
        if (id_in_lane[lane_id[l]] || held[lane_id[l]] == '0) lanes_ok = 1'b0;
        if (DirectMap && lane_id[l] != IdW'(l)) lanes_ok = 1'b0;
        id_in_lane[lane_id[l]] = 1'b1;
      end
    end
    for (int i = 0; i < NumIds; i++) begin
      if (held[i] != '0 && !id_in_lane[i]) lanes_ok = 1'b0;
    end
  end

`ifdef FORMAL
  // ENVIRONMENT
  // Reset in the first cycle only, a push only when not full and a pop only
  // of an ID with an entry.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  m_reset :
  assume property (@(posedge clk_i) init_q != rst_ni);
  m_push :
  assume property (@(posedge clk_i) !push_i || !full_o);
  m_pop :
  assume property (@(posedge clk_i) !pop_i || head_valid_o);

  // PROPERTIES
  a_head_valid :
  assert property (@(posedge clk_i) !rst_ni || head_valid_o == (held[head_id_i] != '0));
  a_head_order :
  assert property (@(posedge clk_i) !rst_ni || !head_valid_o
      || (head_data.id == head_id_i && head_data.seq == pop_seq_q[head_id_i]));
  a_head_lane :
  assert property (@(posedge clk_i) !rst_ni || !head_valid_o
      || (lane_valid[head_lane_o] && lane_id[head_lane_o] == head_id_i));
  a_total :
  assert property (@(posedge clk_i) !rst_ni || taken <= (CountW + 1)'(Depth));
  a_lanes :
  assert property (@(posedge clk_i) !rst_ni || lanes_ok);
  a_full :
  assert property (@(posedge clk_i) !rst_ni || full_o == (taken == (CountW + 1)'(Depth)
      || (!DirectMap && (lanes_free == '0 || (staged_q && lanes_free == 1)))));
  a_empty :
  assert property (@(posedge clk_i) !rst_ni || empty_o == (taken == '0));
`else
  // ENVIRONMENT
  m_push :
  assume property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);
  m_pop :
  assume property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o);

  // PROPERTIES
  a_head_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid_o == (held[head_id_i] != '0));
  a_head_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_o |-> head_data.id == head_id_i && head_data.seq == pop_seq_q[head_id_i]);
  a_head_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_o |-> lane_valid[head_lane_o] && lane_id[head_lane_o] == head_id_i);
  a_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken <= (CountW + 1)'(Depth));
  a_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lanes_ok);
  a_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    full_o == (taken == (CountW + 1)'(Depth)
        || (!DirectMap && (lanes_free == '0 || (staged_q && lanes_free == 1)))));
  a_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty_o == (taken == '0));
`endif

endmodule
