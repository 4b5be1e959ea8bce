// Random push and pop against one lny_fifo depth, checked with a queue

module fifo_checker #(
    parameter int Depth = 4
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  int   push_percent_i,
    input  int   pop_percent_i,
    output int   errors_o,
    output int   pops_o,
    output int   fulls_o
);

  typedef struct packed {
    logic [3:0]  kind;
    logic [36:0] payload;
  } entry_t;

  localparam int CountBits = $clog2(Depth + 1);

  logic                   push;
  logic                   pop;
  entry_t                 push_data;
  entry_t                 pop_data;
  logic                   full;
  logic                   empty;
  logic   [CountBits-1:0] count;
  entry_t                 model     [$];

  lny_fifo #(
      .Depth (Depth),
      .data_t(entry_t)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (push),
      .data_i (push_data),
      .full_o (full),
      .pop_i  (pop),
      .data_o (pop_data),
      .empty_o(empty),
      .count_o(count)
  );

  initial begin
    errors_o = 0;
    pops_o   = 0;
    fulls_o  = 0;
  end

  // Drive on the falling edge from the outputs, so push never meets full
  always @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push <= 1'b0;
      pop  <= 1'b0;
    end else begin
      push <= !full && ($urandom_range(99) < push_percent_i);
      pop <= !empty && ($urandom_range(99) < pop_percent_i);
      push_data <= entry_t'({$urandom(), $urandom()});
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model.delete();
    end else begin
      if (int'(count) != model.size()) begin
        errors_o++;
        $error("fifo %0d: count %0d, expected %0d", Depth, count, model.size());
      end
      if (full != (model.size() == Depth) || empty != (model.size() == 0)) begin
        errors_o++;
        $error("fifo %0d: full %b empty %b with %0d entries", Depth, full, empty, model.size());
      end
      if (model.size() > 0 && pop_data !== model[0]) begin
        errors_o++;
        $error("fifo %0d: head %h, expected %h", Depth, pop_data, model[0]);
      end
      if (full) fulls_o++;
      if (pop) begin
        void'(model.pop_front());
        pops_o++;
      end
      if (push) model.push_back(push_data);
    end
  end

endmodule
