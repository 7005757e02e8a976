// In-order queues per AXI ID in one shared pool, with the oldest entry of each ID in a register.
module tmw_id_queue #(
  parameter int unsigned IdW = 4,
  parameter int unsigned NumLanes = 16,  // IDs held at once; 2**IdW maps each ID to its own lane
  parameter int unsigned Depth = 32,     // entries over all lanes
  parameter type data_t = logic,
  // Take a push into a register and enter it one cycle later, which cuts the path from the
  // pushed ID and data to the lanes. The entry is not at the head in that cycle.
  parameter bit PushRegister = 1'b0,
  // Take the lane of the head from head_lane_i, for a user that looks its ID up a cycle ahead
  // on lookup_id_i
  parameter bit HeadByLane = 1'b0,
  // Take the lane of a pop from pop_lane_i, for a user that registers its pop and applies it
  // a cycle later. The user must not read the head of that lane until the pop has been taken.
  parameter bit PopByLane = 1'b0,
  // Take the lanes of a pop one-hot from pop_hot_i, for a user that forms the pop of each lane
  // apart, so that a late term of the pop reaches no lane select. pop_i must still give the
  // pop and pop_hot_i its lane.
  parameter bit PopByHot = 1'b0,
  localparam int unsigned LaneW = (NumLanes > 1) ? $clog2(NumLanes) : 1,
  localparam int unsigned EntryW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // PUSH
  input  logic                          push_i,
  input  logic [IdW-1:0]                push_id_i,
  input  data_t                         push_data_i,
  output logic                          full_o,
  // OLDEST ENTRY OF ONE ID
  input  logic [IdW-1:0]                head_id_i,
  input  logic [LaneW-1:0]              head_lane_i,
  input  logic [IdW-1:0]                lookup_id_i,
  output logic [LaneW-1:0]              lookup_lane_o,
  output logic                          lookup_hit_o,   // lookup_id_i has a lane or a staged push
  output logic                          head_valid_o,
  output logic [LaneW-1:0]              head_lane_o,
  output data_t                         head_data_o,
  input  logic                          pop_i,
  input  logic [LaneW-1:0]              pop_lane_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [NumLanes-1:0]           pop_hot_i = '0,  // read under PopByHot alone
  /* verilator lint_on UNUSEDSIGNAL */
  // LANES
  output logic [NumLanes-1:0]           lane_valid_o,
  output logic [NumLanes-1:0][IdW-1:0]  lane_id_o,
  output data_t [NumLanes-1:0]          lane_data_o,  // head copy of each lane
  output logic                          empty_o
);

  localparam bit DirectMap = (NumLanes == (1 << IdW));

  typedef logic [EntryW-1:0] entry_t;
  typedef logic [LaneW-1:0] lane_t;

  function automatic logic [NumLanes-1:0] lane_hot(lane_t lane);
    lane_hot = '0;
    lane_hot[lane] = 1'b1;
  endfunction

  // STATE
  logic   [NumLanes-1:0]          lane_valid_q;
  logic   [NumLanes-1:0][IdW-1:0] lane_id_q;
  entry_t [NumLanes-1:0]          lane_head_q;
  entry_t [NumLanes-1:0]          lane_tail_q;
  entry_t [NumLanes-1:0]          lane_second_q; // entry behind the head, in a lane of two or more
  logic   [NumLanes-1:0]          lane_single_q; // lane holds one entry
  data_t  [NumLanes-1:0]          lane_data_q;   // copy of the head entry
  logic   [Depth-1:0]             entry_free_q;

  data_t  pool_data[Depth];
  entry_t pool_next[Depth];

  // PUSH STAGE
  lane_t          pop_lane;
  logic           push;
  logic [IdW-1:0] push_id;
  data_t          push_data;
  logic           full_entries;
  logic           full_lanes;

  if (PushRegister) begin : g_push_register
    localparam int unsigned CountW = $clog2(Depth + 1);

    logic              push_q;
    logic [IdW-1:0]    push_id_q;
    data_t             push_data_q;
    logic [CountW-1:0] taken_q;  // entries held, the staged push included
    logic [CountW-1:0] taken_up;
    logic [CountW-1:0] taken_down;
    logic [CountW-1:0] taken_next;

    // Push and pop arrive late, from a port handshake, so they only select among counts
    // formed from the register
    assign taken_up   = taken_q + 1'b1;
    assign taken_down = taken_q - 1'b1;

    always_comb begin
      case ({push_i, pop_i})
        2'b10:   taken_next = taken_up;
        2'b01:   taken_next = taken_down;
        default: taken_next = taken_q;
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        push_q  <= 1'b0;
        taken_q <= '0;
      end else begin
        push_q  <= push_i;
        taken_q <= taken_next;
      end
    end

    // The staged ID and data are taken on every edge and used only behind push_q, which
    // keeps the push handshake off the enables of these registers
    always_ff @(posedge clk_i) begin
      push_id_q   <= push_id_i;
      push_data_q <= push_data_i;
    end

    assign push      = push_q;
    assign push_id   = push_id_q;
    assign push_data = push_data_q;
    assign full_entries = taken_q == CountW'(Depth);
  end else begin : g_push_direct
    assign push      = push_i;
    assign push_id   = push_id_i;
    assign push_data = push_data_i;
  end

  // PUSH LANE AND ENTRY
  lane_t  push_lane;
  logic   push_hit;
  logic   [NumLanes-1:0] match_hot;     // lane that holds the pushed ID
  logic   [NumLanes-1:0] free_hot;      // lane that a push of a new ID takes
  logic   [NumLanes-1:0] push_hot;      // lane of the push
  logic   [NumLanes-1:0] pop_hot;       // lane of the pop
  logic   [NumLanes-1:0] lane_new_hot;  // lane taken by a new ID at this edge
  logic   [NumLanes-1:0] lane_pair;     // lane holds two entries, if it holds more than one
  logic   [NumLanes-1:0] lane_same;     // push goes to the lane
  entry_t pop_next;
  entry_t pop_read;                     // entry linked behind pop_next
  data_t  pop_data;                     // pool copy of pop_next
  logic   entry_free_any;
  entry_t entry_low;      // lowest free entry
  entry_t entry_new;      // entry that a push takes

  always_comb begin
    entry_free_any = 1'b0;
    entry_low = '0;
    for (int e = Depth - 1; e >= 0; e--) begin
      if (entry_free_q[e]) begin
        entry_free_any = 1'b1;
        entry_low = entry_t'(e);
      end
    end
  end

  if (DirectMap) begin : g_direct
    logic [NumLanes-1:0] push_lane_hot;

    // A staged push takes its lane decoded from a register, so the decode of its ID stays
    // out of every lane update
    if (PushRegister) begin : g_lane_register
      logic [NumLanes-1:0] push_lane_hot_q;

      always_ff @(posedge clk_i) begin
        push_lane_hot_q <= lane_hot(lane_t'(push_id_i));
      end

      assign push_lane_hot = push_lane_hot_q;
    end else begin : g_lane_direct
      assign push_lane_hot = lane_hot(push_lane);
    end

    assign push_lane = lane_t'(push_id);
    assign push_hit = |(push_lane_hot & lane_valid_q);
    assign match_hot = push_hit ? push_lane_hot : '0;
    assign free_hot = push_hit ? '0 : push_lane_hot;
    assign head_lane_o = HeadByLane ? head_lane_i : lane_t'(head_id_i);
    assign head_valid_o = lane_valid_q[head_lane_o];
    assign lookup_lane_o = lane_t'(lookup_id_i);
    assign lookup_hit_o = lane_valid_q[lookup_lane_o] || (PushRegister && push && push_id == lookup_id_i);
    assign full_lanes = 1'b0;
  end else begin : g_cam
    logic  lane_free_any;
    logic  lane_free_two;
    lane_t lane_free;
    lane_t push_match_lane;
    logic  head_match;
    lane_t head_match_lane;
    lane_t lookup_match_lane;
    logic  lookup_match;

    always_comb begin
      lane_free_any = 1'b0;
      lane_free_two = 1'b0;
      lane_free = '0;
      for (int l = NumLanes - 1; l >= 0; l--) begin
        if (!lane_valid_q[l]) begin
          lane_free_two = lane_free_any;
          lane_free_any = 1'b1;
          lane_free = lane_t'(l);
        end
      end
    end

    always_comb begin
      free_hot = '0;
      free_hot[lane_free] = lane_free_any;
    end

    // A staged push takes the lane of its ID from a register. The match is formed in the
    // cycle of push_i against the lanes as the next edge leaves them, so the compare of the
    // pushed ID stays out of every lane update.
    if (PushRegister) begin : g_match_register
      logic [NumLanes-1:0] match_q;
      logic [NumLanes-1:0] match_next;
      logic [NumLanes-1:0] lane_gone_hot;  // lane emptied at this edge

      assign lane_gone_hot = pop_hot & lane_single_q & ~lane_same;

      always_comb begin
        for (int l = 0; l < NumLanes; l++) begin
          match_next[l] = lane_new_hot[l] ? push_id == push_id_i
              : lane_valid_q[l] && !lane_gone_hot[l] && lane_id_q[l] == push_id_i;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          match_q <= '0;
        end else begin
          match_q <= match_next;
        end
      end

      assign match_hot = match_q;
    end else begin : g_match_direct
      always_comb begin
        for (int l = 0; l < NumLanes; l++) begin
          match_hot[l] = lane_valid_q[l] && lane_id_q[l] == push_id;
        end
      end
    end

    always_comb begin
      push_match_lane = '0;
      head_match = 1'b0;
      head_match_lane = '0;
      lookup_match_lane = '0;
      lookup_match = 1'b0;
      for (int l = 0; l < NumLanes; l++) begin
        if (lane_valid_q[l] && lane_id_q[l] == lookup_id_i) begin
          lookup_match = 1'b1;
          lookup_match_lane = lane_t'(l);
        end
        if (match_hot[l]) begin
          push_match_lane = lane_t'(l);
        end
        if (lane_valid_q[l] && lane_id_q[l] == head_id_i) begin
          head_match = 1'b1;
          head_match_lane = lane_t'(l);
        end
      end
    end

    assign push_hit = |match_hot;
    assign push_lane = push_hit ? push_match_lane : lane_free;
    assign head_lane_o = HeadByLane ? head_lane_i : head_match_lane;
    assign head_valid_o = HeadByLane ? lane_valid_q[head_lane_i] : head_match;
    // A staged push owns the lane it will enter
    assign lookup_lane_o = PushRegister && push && push_id == lookup_id_i ? push_lane
        : lookup_match_lane;
    assign lookup_hit_o = lookup_match || (PushRegister && push && push_id == lookup_id_i);
    // Full does not look at the pushed ID, so no path runs from an AXI ID to a ready. A staged
    // push may need a lane of its own, so one more must be free to take another.
    assign full_lanes = !lane_free_any || (PushRegister && push && !lane_free_two);
  end

  if (!PushRegister) begin : g_full_entries
    assign full_entries = !entry_free_any;
  end
  assign full_o = full_entries || full_lanes;

  assign head_data_o  = lane_data_q[head_lane_o];
  assign lane_valid_o = lane_valid_q;
  assign lane_id_o    = lane_id_q;
  assign lane_data_o  = lane_data_q;
  assign empty_o      = !(|lane_valid_q) && !(PushRegister && push);

  // POP
  assign pop_lane = PopByLane ? pop_lane_i : head_lane_o;

  // Each lane keeps the entry behind its head and a flag for a lane of one entry, so a pop
  // compares no pointers to find its last entry and reads the pool once for the new head copy
  // and once for the entry after it.
  if (PopByHot) begin : g_pop_hot
    assign pop_hot = pop_hot_i;
  end else begin : g_pop_lane
    assign pop_hot = pop_i ? lane_hot(pop_lane) : '0;
  end

  assign push_hot    = !push ? '0 : push_hit ? match_hot : free_hot;
  assign pop_next    = lane_second_q[pop_lane];
  assign pop_read    = pool_next[pop_next];
  assign pop_data    = pool_data[pop_next];

  assign lane_new_hot = push_hit ? '0 : push_hot;

  // Each lane forms its pop update from its own state under its bit of pop_hot, so the pop
  // is the last term of every lane update and no lane waits for the pop lane's state to be
  // selected
  always_comb begin
    for (int l = 0; l < NumLanes; l++) begin
      lane_pair[l] = lane_second_q[l] == lane_tail_q[l];
      lane_same[l] = push && push_hit && match_hot[l];
    end
  end

  // ENTRY CHOICE
  // A staged push takes the lowest free entry from a register, chosen at the edge before
  // from the free entries as that edge leaves them. The search over the pool then runs
  // from flops into one register instead of into the enables of the whole pool.
  // A pop frees exactly the head entry of its lane, so the search runs on the registered
  // free entries alone and the late pop only picks between its result and the freed entry.
  if (PushRegister) begin : g_entry_register
    // The register always holds the lowest free entry. A staged push takes it, so the entry
    // that stays lowest is the second lowest free one, which is searched for beside it.
    // Neither search then waits for the register and the decode of its entry.
    localparam int unsigned Groups = (Depth + 7) / 8;

    logic [Groups*8-1:0]    free_padded;
    logic [Groups-1:0]      group_any;
    logic [Groups-1:0]      group_two;     // the group holds two free entries or more
    logic [Groups-1:0][2:0] group_low;
    logic [Groups-1:0][2:0] group_second;
    logic                   second_any;
    entry_t                 second_low;
    logic                   entry_kept_any;  // an entry stays free at this edge
    entry_t                 entry_kept_low;
    entry_t                 entry_freed;     // entry released by a pop
    logic                   freed_lower;
    entry_t                 entry_next;
    entry_t                 entry_q;

    assign free_padded = (Groups * 8)'(entry_free_q);

    // Search in groups of eight, so each search is two short priority chains instead of
    // one over the whole pool
    always_comb begin
      for (int g = 0; g < Groups; g++) begin
        group_any[g] = 1'b0;
        group_two[g] = 1'b0;
        group_low[g] = '0;
        group_second[g] = '0;
        for (int i = 7; i >= 0; i--) begin
          if (free_padded[g*8+i]) begin
            group_two[g] = group_any[g];
            group_second[g] = group_low[g];
            group_any[g] = 1'b1;
            group_low[g] = 3'(i);
          end
        end
      end
    end

    always_comb begin
      logic   above_any;
      entry_t above_low;
      above_any = 1'b0;
      above_low = '0;
      second_any = 1'b0;
      second_low = '0;
      for (int g = Groups - 1; g >= 0; g--) begin
        if (group_any[g]) begin
          second_any = group_two[g] || above_any;
          second_low = group_two[g] ? entry_t'(g * 8 + int'(group_second[g])) : above_low;
          above_any = 1'b1;
          above_low = entry_t'(g * 8 + int'(group_low[g]));
        end
      end
    end

    assign entry_kept_any = push ? second_any : |group_any;
    assign entry_kept_low = push ? second_low : entry_q;
    assign entry_freed = lane_head_q[pop_lane];
    assign freed_lower = !entry_kept_any || entry_freed < entry_kept_low;
    assign entry_next  = pop_i && freed_lower ? entry_freed : entry_kept_low;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q <= '0;
      end else begin
        entry_q <= entry_next;
      end
    end

    assign entry_new = entry_q;
  end else begin : g_entry_direct
    assign entry_new = entry_low;
  end

  // LANE STATE
  // Every lane decides its update from the one-hot lanes of push and pop, so no lane waits
  // for a lane number to be compared.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q  <= '0;
      lane_id_q     <= '0;
      lane_head_q   <= '0;
      lane_tail_q   <= '0;
      lane_second_q <= '0;
      lane_single_q <= '0;
      entry_free_q  <= '1;
    end else begin
      if (push) begin
        entry_free_q[entry_new] <= 1'b0;
      end
      if (pop_i) begin
        entry_free_q[lane_head_q[pop_lane]] <= 1'b1;
      end
      for (int l = 0; l < NumLanes; l++) begin
        if (push_hot[l]) begin
          lane_tail_q[l]   <= entry_new;
          lane_single_q[l] <= !push_hit;
          if (!push_hit) begin
            lane_valid_q[l] <= 1'b1;
            lane_id_q[l]    <= push_id;
            lane_head_q[l]  <= entry_new;
          end else if (lane_single_q[l]) begin
            lane_second_q[l] <= entry_new;
          end
        end
        if (pop_hot[l]) begin
          if (lane_single_q[l] && lane_same[l]) begin
            lane_head_q[l]   <= entry_new;
            lane_single_q[l] <= 1'b1;
          end else if (lane_single_q[l]) begin
            lane_valid_q[l] <= 1'b0;
          end else begin
            lane_head_q[l]   <= lane_second_q[l];
            // A lane of two that takes a push in the same cycle links the new entry only at
            // this edge
            lane_second_q[l] <= lane_pair[l] && lane_same[l] ? entry_new : pop_read;
            lane_single_q[l] <= lane_pair[l] && !lane_same[l];
          end
        end
      end
    end
  end

  // HEAD COPIES AND POOL
  // A pop loads the head copy of its lane also when it empties the lane, because an empty
  // lane's copy is never read. The enable then waits for the pop alone, not for the lane's
  // single flag.
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NumLanes; l++) begin
      if (pop_hot[l]) begin
        lane_data_q[l] <= lane_single_q[l] ? push_data : pop_data;
      end else if (lane_new_hot[l]) begin
        lane_data_q[l] <= push_data;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      pool_data[entry_new] <= push_data;
      if (push_hit) begin
        pool_next[lane_tail_q[push_lane]] <= entry_new;
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // Lint takes the reset in disable iff for a synchronous use of it
  /* verilator lint_off SYNCASYNCNET */
  // verilog_format: off
  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o);
  a_no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> (PopByLane ? lane_valid_q[pop_lane] : head_valid_o));
  a_pop_hot_of_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_hot == (pop_i ? lane_hot(pop_lane) : '0));
  if (DirectMap) begin : g_direct_lane
    a_push_lane_hot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> g_direct.push_lane_hot == lane_hot(push_lane));
  end
  a_new_lane_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push && !push_hit |-> !lane_valid_q[push_lane]);
  if (HeadByLane && !PopByLane) begin : g_head_lane
    a_head_lane_of_id :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pop_i |-> lane_id_q[head_lane_i] == head_id_i);
  end
  a_entry_is_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> entry_free_q[entry_new]);
  a_entry_is_lowest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_free_any |-> entry_new == entry_low);
  for (genvar l = 0; l < NumLanes; l++) begin : g_second
    a_single_is_one_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_valid_q[l] |-> lane_single_q[l] == (lane_head_q[l] == lane_tail_q[l]));
    a_match_of_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        push |-> match_hot[l] == (lane_valid_q[l] && lane_id_q[l] == push_id));
    a_second_is_linked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_valid_q[l] && lane_head_q[l] != lane_tail_q[l]
        |-> lane_second_q[l] == pool_next[lane_head_q[l]]);
  end
  if (PushRegister) begin : g_staged
    a_taken_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        int'(g_push_register.taken_q) == Depth - $countones(entry_free_q) + int'(push));
    a_full_when_no_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !entry_free_any |-> full_o);
  end
  if (!DirectMap) begin : g_unique
    for (genvar a = 0; a < NumLanes; a++) begin : g_a
      for (genvar b = a + 1; b < NumLanes; b++) begin : g_b
        a_one_lane_per_id :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            !(lane_valid_q[a] && lane_valid_q[b] && lane_id_q[a] == lane_id_q[b]));
      end
    end
  end
  // verilog_format: on
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
