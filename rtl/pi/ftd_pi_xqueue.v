// Extrinsic bank queue

module ftd_pi_xqueue #(
    parameter WIDTH = 16,
    parameter DEPTH = 4,
    parameter COUNT_WIDTH = 3
) (
    input wire clk,
    input wire rst_n,
    input wire push_first,
    input wire [WIDTH-1:0] data_first,
    input wire push_second,
    input wire [WIDTH-1:0] data_second,
    input wire pop,
    output wire [WIDTH-1:0] head,
    output wire [COUNT_WIDTH-1:0] count
);

  localparam PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [31:0] DEPTH_LESS_ONE = DEPTH - 1;
  localparam [PTR_WIDTH-1:0] LAST_ENTRY = DEPTH_LESS_ONE[PTR_WIDTH-1:0];

  reg [WIDTH-1:0] entries[0:DEPTH-1];
  reg [PTR_WIDTH-1:0] write_ptr;
  reg [PTR_WIDTH-1:0] read_ptr;
  reg [COUNT_WIDTH-1:0] count_q;
  wire [PTR_WIDTH-1:0] write_next;
  wire [PTR_WIDTH-1:0] write_after;
  wire [PTR_WIDTH-1:0] second_ptr;
  wire [1:0] pushes;

  // Place the second push behind the first when both arrive
  assign write_next = (write_ptr == LAST_ENTRY) ? {PTR_WIDTH{1'b0}} : write_ptr + 1'b1;
  assign write_after = (write_next == LAST_ENTRY) ? {PTR_WIDTH{1'b0}} : write_next + 1'b1;
  assign second_ptr = push_first ? write_next : write_ptr;
  assign pushes = {1'b0, push_first} + {1'b0, push_second};

  // Advance pointers and occupancy
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {PTR_WIDTH{1'b0}};
      read_ptr  <= {PTR_WIDTH{1'b0}};
      count_q   <= {COUNT_WIDTH{1'b0}};
    end else begin
      if (pushes == 2'd2) begin
        write_ptr <= write_after;
      end else if (pushes == 2'd1) begin
        write_ptr <= write_next;
      end
      if (pop) begin
        read_ptr <= (read_ptr == LAST_ENTRY) ? {PTR_WIDTH{1'b0}} : read_ptr + 1'b1;
      end
      count_q <= count_q + {{(COUNT_WIDTH - 2) {1'b0}}, pushes} - {{(COUNT_WIDTH - 1) {1'b0}}, pop};
    end
  end

  // Store the pushed entries
  always @(posedge clk) begin
    if (push_first) begin
      entries[write_ptr] <= data_first;
    end
    if (push_second) begin
      entries[second_ptr] <= data_second;
    end
  end

  assign head  = entries[read_ptr];
  assign count = count_q;

endmodule
