// Random traffic against one lny_ram size, checked with an array model

module ram_checker #(
    parameter int Depth = 64,
    parameter int Width = 64,
    parameter int Salt  = 0
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   errors_o,
    output int   reads_o
);

  localparam int AddrBits = (Depth > 1) ? $clog2(Depth) : 1;

  logic                write_enable;
  logic [AddrBits-1:0] write_address;
  logic [   Width-1:0] write_data;
  logic                read_enable;
  logic [AddrBits-1:0] read_address;
  logic [   Width-1:0] read_data;

  logic [   Width-1:0] model          [Depth];
  logic [   Width-1:0] expected;
  logic                read_pending;
  logic                hold_valid;
  logic                model_known    [Depth];
  logic                expected_known;

  lny_ram #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_enable_i (write_enable),
      .write_address_i(write_address),
      .write_data_i   (write_data),
      .read_enable_i  (read_enable),
      .read_address_i (read_address),
      .read_data_o    (read_data)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int chunk = 0; chunk < Width; chunk += 32) begin
      word = (word << 32) | Width'($urandom());
    end
    return word;
  endfunction

  function automatic logic [AddrBits-1:0] random_address();
    return AddrBits'($urandom_range(Depth - 1));
  endfunction

  initial begin
    errors_o = 0;
    reads_o = 0;
    read_pending = 1'b0;
    hold_valid = 1'b0;
    write_enable = 1'b0;
    read_enable = 1'b0;
    write_address = '0;
    read_address = '0;
    write_data = '0;
    for (int index = 0; index < Depth; index++) model_known[index] = 1'b0;
  end

  // Check, update the model, then drive the next cycle
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // The contents survive a reset, the read port state does not
      read_pending <= 1'b0;
      hold_valid   <= 1'b0;
      write_enable <= 1'b0;
      read_enable  <= 1'b0;
    end else begin
      if (read_pending || hold_valid) begin
        if (expected_known && read_data !== expected) begin
          errors_o++;
          $error("ram %0dx%0d: read data %h, expected %h", Depth, Width, read_data, expected);
        end
      end
      if (read_pending) reads_o++;

      if (read_enable) begin
        expected = model[read_address];
        expected_known = model_known[read_address];
        read_pending <= 1'b1;
        hold_valid   <= 1'b1;
      end else begin
        read_pending <= 1'b0;
      end
      if (write_enable) begin
        model[write_address] = write_data;
        model_known[write_address] = 1'b1;
      end

      write_enable <= ($urandom_range(99) < 60);
      write_address <= random_address();
      write_data <= random_word();
      read_enable <= ($urandom_range(99) < 50);
      // Collide with the write address one time in eight
      if ($urandom_range(7) == 0) begin
        read_address <= write_address;
      end else begin
        read_address <= random_address();
      end
    end
  end

endmodule
