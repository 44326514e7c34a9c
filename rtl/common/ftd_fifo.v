// Flop FIFO

module ftd_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter COUNT_WIDTH = 3
) (
    input wire clk,
    input wire rst_n,
    input wire in_valid,
    output wire in_ready,
    input wire [WIDTH-1:0] in_data,
    output wire out_valid,
    input wire out_ready,
    output wire [WIDTH-1:0] out_data,
    output wire [COUNT_WIDTH-1:0] count
);

  localparam PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [31:0] DEPTH_LESS_ONE = DEPTH - 1;
  localparam [PTR_WIDTH-1:0] LAST_ENTRY = DEPTH_LESS_ONE[PTR_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] ONE_LEFT = DEPTH_LESS_ONE[COUNT_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] ONE_ENTRY = 1;

  reg [WIDTH-1:0] entries[0:DEPTH-1];
  reg [PTR_WIDTH-1:0] write_ptr;
  reg [PTR_WIDTH-1:0] read_ptr;
  reg [COUNT_WIDTH-1:0] count_q;
  reg full_q;
  reg empty_q;
  wire push;
  wire pop;

  assign push = in_valid && !full_q;
  assign pop  = out_ready && !empty_q;

  // Advance pointers and occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {PTR_WIDTH{1'b0}};
      read_ptr <= {PTR_WIDTH{1'b0}};
      count_q <= {COUNT_WIDTH{1'b0}};
      full_q <= 1'b0;
      empty_q <= 1'b1;
    end else begin
      if (push) begin
        write_ptr <= (write_ptr == LAST_ENTRY) ? {PTR_WIDTH{1'b0}} : write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= (read_ptr == LAST_ENTRY) ? {PTR_WIDTH{1'b0}} : read_ptr + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
        full_q  <= (count_q == ONE_LEFT);
        empty_q <= 1'b0;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
        full_q  <= 1'b0;
        empty_q <= (count_q == ONE_ENTRY);
      end
    end
  end

  // Store the pushed word
  always @(posedge clk) begin
    if (push) begin
      entries[write_ptr] <= in_data;
    end
  end

  assign in_ready = !full_q;
  assign out_valid = !empty_q;
  assign out_data = entries[read_ptr];
  assign count = count_q;

endmodule
