// Properties of lny_fifo, bound into every instance

module fifo_check #(
    parameter int  Depth       = 4,
    parameter int  DataBits    = 1,
    parameter int  CountBits   = 3,
    parameter int  PointerBits = 2
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   push,
    input logic                   pop,
    input logic [   DataBits-1:0] data_i,
    input logic [   DataBits-1:0] data_o,
    input logic [  CountBits-1:0] count_q,
    input logic [PointerBits-1:0] write_pointer_q,
    input logic [PointerBits-1:0] read_pointer_q,
    input logic [   DataBits-1:0] storage_q      [Depth]
);

  // One entry at a time is followed from push to pop. The proof picks which
  // one, and simulation follows the next push whenever it is free.
  typedef logic [DataBits-1:0] data_t;

  logic                 track_start;
  logic                 tracking_q;
  data_t                tracked_q;
  logic [CountBits-1:0] ahead_q;
  logic [CountBits-1:0] held_q;
  logic [CountBits-1:0] pointer_span;
  logic                 pointers_ok;
  logic                 tracked_stored;

`ifdef FORMAL
  (* anyseq *) logic track_choice;
  assign track_start = track_choice;
`else
  assign track_start = 1'b1;
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      tracked_q  <= '0;
      ahead_q    <= '0;
      held_q     <= '0;
    end else begin
      held_q <= held_q + CountBits'(push) - CountBits'(pop);
      if (!tracking_q && push && track_start) begin
        tracking_q <= 1'b1;
        tracked_q  <= data_i;
        ahead_q    <= count_q - CountBits'(pop);
      end else if (tracking_q && pop) begin
        if (ahead_q == '0) tracking_q <= 1'b0;
        else ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Entries between the pointers, a full FIFO having them equal
  assign pointer_span = CountBits'((int'(write_pointer_q) + Depth - int'(read_pointer_q)) % Depth);
  assign pointers_ok = (int'(write_pointer_q) < Depth) && (int'(read_pointer_q) < Depth) &&
      (pointer_span == ((int'(count_q) == Depth) ? '0 : count_q));
  assign tracked_stored = storage_q[(int'(read_pointer_q) + int'(ahead_q)) % Depth] == tracked_q;

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (int'(count_q) <= Depth);
      assert (count_q == held_q);
      assert (pointers_ok);
      assert (!tracking_q || ahead_q < count_q);
      assert (!tracking_q || tracked_stored);
      assert (!(tracking_q && ahead_q == '0) || data_o == tracked_q);
    end
  end
`else
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q) <= Depth)
  else $error("fifo_check: count past depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == held_q)
  else $error("fifo_check: count %0d, entries held %0d", count_q, held_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) pointers_ok)
  else $error("fifo_check: pointers disagree with the count");

  assert property (@(posedge clk_i) disable iff (!rst_ni) tracking_q |-> ahead_q < count_q)
  else $error("fifo_check: followed entry lost");

  assert property (@(posedge clk_i) disable iff (!rst_ni) tracking_q |-> tracked_stored)
  else $error("fifo_check: followed entry overwritten");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tracking_q && ahead_q == '0) |-> data_o == tracked_q)
  else $error("fifo_check: head is not the followed entry");
`endif

endmodule
