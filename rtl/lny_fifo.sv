// Flop FIFO with first-word fall-through output

module lny_fifo #(
    parameter  int  Depth       = 4,
    parameter  type data_t      = logic,
    localparam int  CountBits   = $clog2(Depth + 1),
    localparam int  PointerBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_i,
    input  data_t                 data_i,
    output logic                  full_o,
    input  logic                  pop_i,
    output data_t                 data_o,
    output logic                  empty_o,
    output logic  [CountBits-1:0] count_o
);

  localparam logic [PointerBits-1:0] LastEntry = PointerBits'(Depth - 1);
  localparam logic [CountBits-1:0] FullCount = CountBits'(Depth);

  data_t                   storage_q       [Depth];
  logic  [PointerBits-1:0] write_pointer_q;
  logic  [PointerBits-1:0] read_pointer_q;
  logic  [  CountBits-1:0] count_q;
  logic                    push;
  logic                    pop;

  assign push = push_i && !full_o;
  assign pop  = pop_i && !empty_o;

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) storage_q[write_pointer_q] <= data_i;
  end

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= (write_pointer_q == LastEntry) ? '0 : write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= (read_pointer_q == LastEntry) ? '0 : read_pointer_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  assign full_o  = (count_q == FullCount);
  assign empty_o = (count_q == '0);
  assign count_o = count_q;
  assign data_o  = storage_q[read_pointer_q];

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push_i && full_o))
  else $error("lny_fifo: push while full");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pop_i && empty_o))
  else $error("lny_fifo: pop while empty");

  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q) <= Depth)
  else $error("lny_fifo: count past depth");

  // Both pointers wrap at the last entry, so a depth that is not a power of
  // two never reads or writes past the storage
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(read_pointer_q) < Depth && int'(write_pointer_q) < Depth)
  else $error("lny_fifo: pointer past the last entry");

endmodule
