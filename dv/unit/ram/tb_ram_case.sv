// One size of the RAM wrapper under random traffic, checked against a behavioural model.
module tb_ram_case #(
  parameter int unsigned Depth = 32,
  parameter int unsigned Width = 64,
  parameter int          ExpKind = -1,  // -1 flops, else the macro kind the wrapper must choose
  parameter int unsigned ExpRows = 0,
  parameter int unsigned ExpCols = 0,
  parameter int unsigned Cycles = 20000,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic        clk_i,
  input  int unsigned seed_i,
  output logic        done_o,
  output int          errors_o,
  output int          checks_o,
  output int          same_o,     // reads of the word written in the same cycle
  output int          after_o,    // reads of the word written in the cycle before
  output int          held_o      // cycles without a read that hold a known word
);

  localparam int MaxErrors = 10;

  // DUT
  logic             write;
  logic [AddrW-1:0] write_addr;
  logic [Width-1:0] write_data;
  logic             read;
  logic [AddrW-1:0] read_addr;
  logic [Width-1:0] read_data;

  tmw_ram_1r1w #(
    .Depth(Depth),
    .Width(Width)
  ) u_dut (
    .clk_i       (clk_i),
    .write_i     (write),
    .write_addr_i(write_addr),
    .write_data_i(write_data),
    .read_i      (read),
    .read_addr_i (read_addr),
    .read_data_o (read_data)
  );

  // RANDOM SOURCE
  // xorshift32, seeded per case so the cases draw apart
  int unsigned state;

  function automatic int unsigned draw();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned draw_below(int unsigned n);
    return draw() % n;
  endfunction

  function automatic logic [Width-1:0] draw_word();
    logic [Width-1:0] word = '0;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'(draw());
    end
    return word;
  endfunction

  // MODEL
  // The word read at an edge is the one written before that edge, and holds until the next read.
  logic [Width-1:0] model_mem  [Depth];
  bit               model_valid[Depth];
  logic [Width-1:0] expected;
  bit               known;
  bit               last_write;
  logic [AddrW-1:0] last_addr;

  // TRAFFIC
  // Epochs of 200 cycles, each with its own write and read rates and either all
  // addresses or a hot set of three, which makes reads of the word being written
  // and of the one written a cycle before.
  int unsigned write_pct;
  int unsigned read_pct;
  bit          hot;
  int unsigned hot_addr[3];

  function automatic logic [AddrW-1:0] draw_addr();
    if (hot) return AddrW'(hot_addr[draw_below(3)]);
    return AddrW'(draw_below(Depth));
  endfunction

  task automatic new_epoch();
    int unsigned rates[4] = '{5, 30, 70, 100};
    write_pct = rates[draw_below(4)];
    read_pct = rates[draw_below(4)];
    hot = draw_below(2) == 0;
    for (int i = 0; i < 3; i++) hot_addr[i] = draw_below(Depth);
  endtask

  task automatic fail(string msg);
    errors_o++;
    $error("ram %0dx%0d: %s", Depth, Width, msg);
  endtask

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    checks_o = 0;
    same_o = 0;
    after_o = 0;
    held_o = 0;
    write = 1'b0;
    read = 1'b0;
    write_addr = '0;
    read_addr = '0;
    write_data = '0;
    known = 1'b0;
    last_write = 1'b0;
    last_addr = '0;
    foreach (model_valid[i]) model_valid[i] = 1'b0;
    repeat (3) @(posedge clk_i);
    #1;
    state = seed_i * 32'h9e3779b9 + Depth * 131 + Width;
    if (state == 0) state = 1;
    for (int cycle = 0; cycle < Cycles && errors_o < MaxErrors; cycle++) begin
      if (cycle % 200 == 0) new_epoch();
      write = draw_below(100) < write_pct;
      write_addr = draw_addr();
      write_data = draw_word();
      read = draw_below(100) < read_pct;
      read_addr = draw_addr();
      @(posedge clk_i);
      if (known && !read) held_o++;
      if (read && model_valid[read_addr]) begin
        same_o += int'(write && write_addr == read_addr);
        after_o += int'(last_write && last_addr == read_addr);
      end
      last_write = write;
      last_addr = write_addr;
      if (read) begin
        known = model_valid[read_addr];
        expected = model_mem[read_addr];
      end
      if (write) begin
        model_mem[write_addr] = write_data;
        model_valid[write_addr] = 1'b1;
      end
      #1;
      if (known) begin
        checks_o++;
        if (read_data !== expected) begin
          fail($sformatf("cycle %0d: read %h, model %h", cycle, read_data, expected));
        end
      end
    end
    write = 1'b0;
    read = 1'b0;
    done_o = 1'b1;
  end

  // MAPPING
  if (ExpKind < 0) begin : g_check_flops
    initial begin
      if (Depth * Width > 4096) $error("ram %0dx%0d: expected in flops", Depth, Width);
      $display("ram %0dx%0d: flops", Depth, Width);
    end
  end else begin : g_check_macros
    initial begin
      $display("ram %0dx%0d: macro kind %0d, %0d rows, %0d columns", Depth, Width,
               u_dut.g_macros.Kind, u_dut.g_macros.Rows, u_dut.g_macros.Cols);
      if (int'(u_dut.g_macros.Kind) != ExpKind || u_dut.g_macros.Rows != ExpRows ||
          u_dut.g_macros.Cols != ExpCols) begin
        $error("ram %0dx%0d: expected kind %0d, %0d rows, %0d columns", Depth, Width, ExpKind,
               ExpRows, ExpCols);
      end
    end
  end

endmodule
