// Synchronous first-word-fall-through FIFO in flops.
module uaru_fifo #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 8,
    parameter type data_t = logic [Width-1:0],
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               clear,      // empty the FIFO, takes priority over push and pop
    input  logic               push,       // only while not full
    input  data_t              push_data,
    input  logic               pop,        // only while not empty
    output data_t              pop_data,   // head entry, valid while not empty
    output logic               full,
    output logic               empty,
    output logic  [CountW-1:0] count
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastIndex = PtrW'(Depth - 1);

  data_t            entries   [Depth];
  logic  [PtrW-1:0] write_ptr;
  logic  [PtrW-1:0] read_ptr;

  assign full     = (count == CountW'(Depth));
  assign empty    = (count == '0);
  assign pop_data = entries[read_ptr];

  // STORAGE
  always_ff @(posedge clk) begin
    if (push && !clear) entries[write_ptr] <= push_data;
  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else if (clear) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else if (push || pop) begin
      if (push) write_ptr <= (write_ptr == LastIndex) ? '0 : write_ptr + 1'b1;
      if (pop) read_ptr <= (read_ptr == LastIndex) ? '0 : read_ptr + 1'b1;
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

endmodule
