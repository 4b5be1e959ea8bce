  // CRC_WINDOW register and a CRC limit retrain on a written window, included in tb_link

  localparam int RegCrcWindow     = 'h13;
  localparam int CrcWindowReset   = 1024;
  localparam int CrcWindowWritten = 64;

  // Reset value, a refused 0, and bits above 15 that read as zero
  task automatic check_crc_window(int s);
    logic [31:0] value;
    logic [31:0] ignored;
    reg_read(s, RegCrcWindow, value);
    if (value != 32'(CrcWindowReset)) board.fail($sformatf("side %0d: CRC_WINDOW reads %0d after reset", s, value));

    reg_access(s, 1'b1, RegCrcWindow, 32'd0, 1'b1, ignored);
    reg_read(s, RegCrcWindow, value);
    if (value != 32'(CrcWindowReset)) board.fail($sformatf("side %0d: CRC_WINDOW reads %0d after a write of 0", s, value));

    reg_write(s, RegCrcWindow, 32'hFFFF_0000 | 32'(CrcWindowWritten));
    reg_read(s, RegCrcWindow, value);
    if (value != 32'(CrcWindowWritten)) begin
      board.fail($sformatf("side %0d: CRC_WINDOW reads %0h after a write of %0h", s, value,
                           32'hFFFF_0000 | 32'(CrcWindowWritten)));
    end
  endtask

  task automatic test_crc_window();
    int retrains_before;
    int reloads_before;
    int waited;
    int position;
    int value;

    random_clocks(0.3);
    bring_up("after reset");
    check_training_results("after reset");
    for (int s = 0; s < 2; s++) check_crc_window(s);
    board.saw("CRC_WINDOW checked");

    reg_write(0, RegCrcLimit, 32'd4);
    reg_write(1, RegCrcLimit, 32'd4);
    set_traffic(70, 75);
    cycles(1000);

    // A CRC wire of the sideband group fails about half the words, so a
    // 64-cycle window collects far more than four errors
    for (int s = 0; s < 2; s++) up_fell_once[s] = 1'b0;
    retrains_before = event_count[1][EVENT_RETRAIN];
    reloads_before  = board.seen("credit reload");
    position = 16 + $urandom_range(15);
    value    = $urandom_range(1);
    wire_into[1].stick(tb_link_wire::group_base(WireGroups - 1) + position, 1'(value));
    $display("tb_link: wire %0d of the sideband group into B stuck at %0d at %0t", position, value, $time);

    waited = 0;
    while (event_count[1][EVENT_RETRAIN] == retrains_before && waited < 4000) begin
      cycles(1);
      waited++;
    end
    if (event_count[1][EVENT_RETRAIN] == retrains_before) begin
      board.fail($sformatf("no retrain from the CRC error limit within 4000 cycles with CRC_WINDOW %0d",
                           CrcWindowWritten));
    end else begin
      $display("tb_link: B retrained %0d cycles after the wire died", waited);
    end
    wait_settled(8000, "CRC limit retrain");
    if (up_fell_once[0] || up_fell_once[1]) board.fail("link_up_o fell during the CRC limit retrain");
    if (board.seen("credit reload") != reloads_before) board.fail("credits reloaded after a keep retrain");
    check_remap("after the CRC limit retrain");
    board.saw("CRC limit retrain with a written window");
    drain_and_check(20000);
  endtask
