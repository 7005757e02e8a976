// One-read one-write RAM with a registered read port.
module tmw_ram_1r1w #(
  parameter int unsigned Depth = 32,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic             clk_i,
  input  logic             write_i,
  input  logic [AddrW-1:0] write_addr_i,
  input  logic [Width-1:0] write_data_i,
  input  logic             read_i,
  input  logic [AddrW-1:0] read_addr_i,
  output logic [Width-1:0] read_data_o
);

  // The word read comes one cycle after read_i and holds while read_i is low. A read and a
  // write of one address in one cycle read the old word. Contents are not reset, every user
  // tracks valid entries.

  // Arrays of up to 4,096 bits stay in flops, larger ones go to the platform's 1R1W
  // register-file macros.
  localparam int unsigned FlopBits = 4096;
  localparam int unsigned NumKinds = 3;

  // MACRO CHOICE
  // Kind 0: fakeregfile_128x64, 1: fakeregfile_64x64, 2: fakeregfile_32x46. The array is
  // tiled by depth and width in the kind of least total macro area, unused bits tied low.
  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    return (kind == 2) ? 46 : 64;
  endfunction

  // Area in 0.001 um2, from the macro libraries
  function automatic longint unsigned kind_area(int unsigned kind);
    case (kind)
      0: return 275188;
      1: return 229324;
      default: return 82413;
    endcase
  endfunction

  function automatic int unsigned tiles(int unsigned kind);
    int unsigned rows;
    int unsigned cols;
    rows = (Depth + kind_depth(kind) - 1) / kind_depth(kind);
    cols = (Width + kind_width(kind) - 1) / kind_width(kind);
    return rows * cols;
  endfunction

  function automatic longint unsigned tiled_area(int unsigned kind);
    return 64'(tiles(kind)) * kind_area(kind);
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < NumKinds; kind++) begin
      if (tiled_area(kind) < tiled_area(best)) begin
        best = kind;
      end
    end
    return best;
  endfunction

  if (Depth * Width <= FlopBits) begin : g_flops

    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        mem[write_addr_i] <= write_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_data_o <= mem[read_addr_i];
      end
    end

  end else begin : g_macros

    localparam int unsigned Kind = best_kind();
    localparam int unsigned MacroDepth = kind_depth(Kind);
    localparam int unsigned MacroWidth = kind_width(Kind);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    // WRITE BUFFER
    // Writes reach the macros one cycle late. A read of the buffered address takes the
    // buffered word, so the macros never read and write one address in one cycle, whose
    // result their libraries leave open. No reset: a stray write at power-up lands before
    // any valid word.
    logic             pend_valid_q;
    logic [AddrW-1:0] pend_addr_q;
    logic [Width-1:0] pend_data_q;

    always_ff @(posedge clk_i) begin
      pend_valid_q <= write_i;
    end

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        pend_addr_q <= write_addr_i;
        pend_data_q <= write_data_i;
      end
    end

    // ADDRESSES
    logic [      RowW-1:0] write_row;
    logic [MacroAddrW-1:0] write_word;
    logic [      PadW-1:0] write_pad;
    logic [      RowW-1:0] read_row;
    logic [MacroAddrW-1:0] read_word;
    logic                  hit;
    logic                  macro_read;

    assign write_row = RowW'(pend_addr_q / MacroDepth);
    assign write_word = MacroAddrW'(pend_addr_q);
    assign write_pad = PadW'(pend_data_q);
    assign read_row = RowW'(read_addr_i / MacroDepth);
    assign read_word = MacroAddrW'(read_addr_i);
    assign hit = pend_valid_q && (pend_addr_q == read_addr_i);
    assign macro_read = read_i && !hit;

    // MACROS
    // Rows past the last read as zero, so every row index is in range.
    logic [PadW-1:0] row_data[2**RowW];

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic wen;
      logic ren;

      assign wen = pend_valid_q && (write_row == RowW'(r));
      assign ren = macro_read && (read_row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Kind == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (ren),
            .raddr_in (read_word),
            .rdata_out(row_data[r][c*MacroWidth+:MacroWidth]),
            .wclk     (clk_i),
            .wen_in   (wen),
            .waddr_in (write_word),
            .wdata_in (write_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
          );
        end else if (Kind == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (ren),
            .raddr_in (read_word),
            .rdata_out(row_data[r][c*MacroWidth+:MacroWidth]),
            .wclk     (clk_i),
            .wen_in   (wen),
            .waddr_in (write_word),
            .wdata_in (write_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .ren_in   (ren),
            .raddr_in (read_word),
            .rdata_out(row_data[r][c*MacroWidth+:MacroWidth]),
            .wclk     (clk_i),
            .wen_in   (wen),
            .waddr_in (write_word),
            .wdata_in (write_pad[c*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
          );
        end
      end
    end

    for (genvar r = Rows; r < 2 ** RowW; r++) begin : g_no_row
      assign row_data[r] = '0;
    end

    // READ
    // The macro word is valid for the cycle after its read only, so the hold register takes
    // it as the read ends, and takes the buffered word at a hit.
    logic             macro_q;
    logic [ RowW-1:0] row_q;
    logic [Width-1:0] macro_data;
    logic [Width-1:0] hold_q;

    always_ff @(posedge clk_i) begin
      macro_q <= macro_read;
    end

    always_ff @(posedge clk_i) begin
      if (macro_read) begin
        row_q <= read_row;
      end
    end

    assign macro_data = row_data[row_q][Width-1:0];

    always_ff @(posedge clk_i) begin
      if (read_i && hit) begin
        hold_q <= pend_data_q;
      end else if (!read_i && macro_q) begin
        hold_q <= macro_data;
      end
    end

    assign read_data_o = macro_q ? macro_data : hold_q;

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write_in_range :
  assert property (@(posedge clk_i) write_i |-> int'(write_addr_i) < Depth);
  a_read_in_range :
  assert property (@(posedge clk_i) read_i |-> int'(read_addr_i) < Depth);
  a_read_holds :
  assert property (@(posedge clk_i) !read_i && !$isunknown(read_data_o) |=> $stable(read_data_o));
`endif

endmodule
