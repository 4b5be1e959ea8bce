// Register-bus driver: one access at a time, valid held through ready

class switch_reg_access;
  bit        write;
  reg_addr_t addr;
  reg_data_t wdata;
  reg_data_t rdata;
  bit        error;
  bit        done;
  int        wait_cycles;
endclass

class switch_regbus;
  virtual tb_switch_if vif;
  switch_reg_access    queue[$];
  switch_reg_access    current;
  bit                  answered;

  function new(virtual tb_switch_if vif_value);
    vif = vif_value;
  endfunction

  function switch_reg_access start(bit write, reg_addr_t addr, reg_data_t wdata);
    switch_reg_access access;
    access = new();
    access.write = write;
    access.addr = addr;
    access.wdata = wdata;
    queue.push_back(access);
    return access;
  endfunction

  function void reset();
    queue.delete();
    current = null;
    answered = 1'b0;
  endfunction

  function bit idle();
    return current == null && queue.size() == 0;
  endfunction

  function void step();
    reg_req_t request;
    request = '0;
    if (vif.reg_rsp.ready && (current == null || answered)) begin
      fail($sformatf("register bus: ready with no access waiting"));
    end

    // The request stays up in the ready cycle and drops after it
    if (current != null && answered) begin
      current.done = 1'b1;
      current = null;
      answered = 1'b0;
    end else if (current != null) begin
      current.wait_cycles++;
      if (vif.reg_rsp.ready) begin
        current.rdata = vif.reg_rsp.rdata;
        current.error = vif.reg_rsp.error;
        answered = 1'b1;
      end else if (current.wait_cycles > 8) begin
        fail($sformatf("register bus: no answer to address %h", current.addr));
        current.done = 1'b1;
        current.error = 1'b1;
        current = null;
      end
    end else if (queue.size() != 0) begin
      current = queue.pop_front();
    end
    if (current != null) begin
      request.valid = 1'b1;
      request.write = current.write;
      request.addr = current.addr;
      request.wdata = current.wdata;
    end
    vif.reg_req = request;
  endfunction
endclass
