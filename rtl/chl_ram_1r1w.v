module chl_ram_1r1w (
    clk,
    ren,
    raddr,
    rdata,
    wen,
    waddr,
    wdata,
    wmask
);
  parameter DEPTH = 64;
  parameter WIDTH = 8;

  localparam ADDR_W = $clog2(DEPTH);
  localparam MASK_W = (WIDTH + 7) / 8;
  localparam FLOP_MAX_BITS = 4096;
  localparam MACRO_ROWS = 128;
  localparam MACRO_ROW_W = 7;
  localparam MACRO_WIDTH = 64;

  input clk;
  input ren;
  input [ADDR_W-1:0] raddr;
  output [WIDTH-1:0] rdata;
  input wen;
  input [ADDR_W-1:0] waddr;
  input [WIDTH-1:0] wdata;
  input [MASK_W-1:0] wmask;

  // byte enables to bits, a partial top byte taking the last enable
  wire [WIDTH-1:0] write_bits;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin : g_write_bit
      assign write_bits[bit_index] = wmask[bit_index/8];
    end
  endgenerate

  generate
    if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] read_q;

      always @(posedge clk) begin
        if (wen) begin
          mem[waddr] <= (mem[waddr] & ~write_bits) | (wdata & write_bits);
        end
      end

      always @(posedge clk) begin
        if (ren) begin
          read_q <= mem[raddr];
        end
      end

      assign rdata = read_q;
    end else if ((WIDTH == MACRO_WIDTH) && (DEPTH % MACRO_ROWS == 0)) begin : g_macro_rows
      // each macro holds MACRO_ROWS rows, picked by the address bits above the row
      localparam MACROS = DEPTH / MACRO_ROWS;
      localparam SELECT_W = (MACROS > 1) ? ADDR_W - MACRO_ROW_W : 1;

      wire [SELECT_W-1:0] read_select;
      wire [SELECT_W-1:0] write_select;
      wire [MACROS*MACRO_WIDTH-1:0] read_words;
      reg [SELECT_W-1:0] read_select_q;
      reg [WIDTH-1:0] read_row;
      integer macro;

      if (MACROS > 1) begin : g_select
        assign read_select  = raddr[ADDR_W-1:MACRO_ROW_W];
        assign write_select = waddr[ADDR_W-1:MACRO_ROW_W];
      end else begin : g_single
        assign read_select  = 1'b0;
        assign write_select = 1'b0;
      end

      always @(posedge clk) begin
        if (ren) begin
          read_select_q <= read_select;
        end
      end

      always @(*) begin
        read_row = {WIDTH{1'b0}};
        for (macro = 0; macro < MACROS; macro = macro + 1) begin
          if (read_select_q == macro[SELECT_W-1:0]) begin
            read_row = read_words[macro*MACRO_WIDTH+:MACRO_WIDTH];
          end
        end
      end

      genvar part;
      for (part = 0; part < MACROS; part = part + 1) begin : g_part
        localparam [SELECT_W-1:0] SELECT = part;

        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (ren & (read_select == SELECT)),
            .raddr_in (raddr[MACRO_ROW_W-1:0]),
            .rdata_out(read_words[part*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (wen & (write_select == SELECT)),
            .waddr_in (waddr[MACRO_ROW_W-1:0]),
            .wdata_in (wdata),
            .wmask_in (write_bits)
        );
      end

      assign rdata = read_row;
    end else if ((WIDTH < MACRO_WIDTH) && (MACRO_WIDTH % WIDTH == 0) &&
                 (DEPTH * WIDTH == MACRO_ROWS * MACRO_WIDTH)) begin : g_macro
      // several entries share one macro row, each written through its own slice of the mask
      localparam LANES = MACRO_WIDTH / WIDTH;
      localparam LANE_W = ADDR_W - MACRO_ROW_W;

      wire [LANE_W-1:0] read_lane = raddr[LANE_W-1:0];
      wire [LANE_W-1:0] write_lane = waddr[LANE_W-1:0];
      wire [MACRO_WIDTH-1:0] write_mask;
      wire [MACRO_WIDTH-1:0] read_word;
      reg [LANE_W-1:0] read_lane_q;
      reg [WIDTH-1:0] read_entry;
      integer lane;

      always @(posedge clk) begin
        if (ren) begin
          read_lane_q <= read_lane;
        end
      end

      always @(*) begin
        read_entry = {WIDTH{1'b0}};
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (read_lane_q == lane[LANE_W-1:0]) begin
            read_entry = read_word[lane*WIDTH+:WIDTH];
          end
        end
      end

      genvar l;
      for (l = 0; l < LANES; l = l + 1) begin : g_lane
        localparam [LANE_W-1:0] LANE = l;
        assign write_mask[l*WIDTH+:WIDTH] = {WIDTH{write_lane == LANE}} & write_bits;
      end

      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (ren),
          .raddr_in (raddr[ADDR_W-1:LANE_W]),
          .rdata_out(read_word),
          .wclk     (clk),
          .wen_in   (wen),
          .waddr_in (waddr[ADDR_W-1:LANE_W]),
          .wdata_in ({LANES{wdata}}),
          .wmask_in (write_mask)
      );

      assign rdata = read_entry;
    end else begin : g_unsupported
      // no macro mapping for this shape, so elaboration stops here
      chl_ram_1r1w_shape_not_mapped u_stop ();
    end
  endgenerate

endmodule
