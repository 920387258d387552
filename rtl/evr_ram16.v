module evr_ram16 #(
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             write_i,
    input  wire [      3:0] write_addr_i,
    input  wire [WIDTH-1:0] write_data_i,
    input  wire [      3:0] read_addr_i,
    output wire [WIDTH-1:0] read_data_o
);

  localparam integer DEPTH = 16;

  // sixteen words map to flops, so the read is asynchronous
  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (write_i) begin
      mem[write_addr_i] <= write_data_i;
    end
  end

  assign read_data_o = mem[read_addr_i];

endmodule
