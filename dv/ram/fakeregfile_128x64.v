module fakeregfile_128x64 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);
  localparam ROWS = 128;
  localparam ROW_W = 7;
  localparam WIDTH = 64;

  input rclk;
  input ren_in;
  input [ROW_W-1:0] raddr_in;
  output [WIDTH-1:0] rdata_out;
  input wclk;
  input wen_in;
  input [ROW_W-1:0] waddr_in;
  input [WIDTH-1:0] wdata_in;
  input [WIDTH-1:0] wmask_in;

  reg [WIDTH-1:0] mem[0:ROWS-1];
  reg [WIDTH-1:0] rdata_out;

  // masked bits written in the cycle of a read of the same row read as unknown, so that a
  // design relying on either order of the two ports fails in four-state simulation
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= (mem[raddr_in] & ~wmask_in) | ({WIDTH{1'bx}} & wmask_in);
      end else begin
        rdata_out <= mem[raddr_in];
      end
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
