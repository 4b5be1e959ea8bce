// Tag ownership in lny_ni_tags: every tag is in exactly one place

module ni_tags_check #(
    parameter int Tags      = 64,
    parameter int TagBits   = 6,
    parameter int CountBits = 7
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 alloc_i,
    input logic [  TagBits-1:0] alloc_tag,
    input logic [     Tags-1:0] busy_q,
    input logic [     Tags-1:0] live_q,
    input logic [CountBits-1:0] fresh_q,
    input logic [CountBits-1:0] in_use_q,
    input logic [  TagBits-1:0] free_slots     [Tags],
    input logic [CountBits-1:0] free_count,
    input logic [  TagBits-1:0] free_read_q
);

  // A tag is busy, not yet handed out (at or above the fresh count), or
  // held by the free list between its read pointer and the count
  logic [Tags-1:0] placed_once;
  logic            alloc_ok;
  logic            in_use_ok;  // also every free-list entry names a tag
  logic            live_ok;

  always_comb begin
    int busy_total;
    busy_total = 0;
    for (int tag = 0; tag < Tags; tag++) begin
      int places;
      places = int'(busy_q[tag]) + int'(tag >= int'(fresh_q));
      for (int entry = 0; entry < Tags; entry++) begin
        if (entry < int'(free_count) &&
            free_slots[(int'(free_read_q) + entry) % Tags] == TagBits'(tag)) begin
          places++;
        end
      end
      placed_once[tag] = places == 1;
      busy_total += int'(busy_q[tag]);
    end
    in_use_ok = busy_total == int'(in_use_q);
    for (int entry = 0; entry < Tags; entry++) begin
      if (entry < int'(free_count) && int'(free_slots[(int'(free_read_q) + entry) % Tags]) >= Tags) begin
        in_use_ok = 1'b0;
      end
    end
  end

  assign alloc_ok = !alloc_i || (int'(alloc_tag) < Tags && !busy_q[alloc_tag]);
  assign live_ok  = ((live_q & ~busy_q) == '0) && (int'(fresh_q) <= Tags);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (alloc_ok);
      assert (&placed_once);
      assert (in_use_ok);
      assert (live_ok);
    end
  end
`else
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_ok)
  else $error("ni_tags_check: tag %0d allocated while busy", alloc_tag);

  assert property (@(posedge clk_i) disable iff (!rst_ni) &placed_once)
  else $error("ni_tags_check: tags %b not in exactly one place", ~placed_once);

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_use_ok)
  else $error("ni_tags_check: in-use count %0d disagrees with the busy tags", in_use_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) live_ok)
  else $error("ni_tags_check: live tag not busy");
`endif

endmodule
