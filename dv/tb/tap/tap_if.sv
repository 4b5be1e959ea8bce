// JTAG pins of one row chain

interface tap_if;
  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic tdo;
endinterface
