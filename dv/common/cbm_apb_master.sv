// APB4 master for module testbenches. Call write(addr, data[, strb]),
// write_err(addr, data, strb, err) and read(addr, data, err) hierarchically.
// The setup phase is driven at the call, so a call at a rising edge is seen at
// the next edge, and each task returns at the edge that completes its access.
// Calls are made at a rising edge or between edges, never at a falling edge.
// PSLVERR comes back as err. No PREADY within TimeoutCycles is an $error.
module cbm_apb_master #(
    parameter int unsigned AddrW = 16,
    parameter int unsigned DataW = 32,
    parameter int unsigned TimeoutCycles = 10000
) (
    input logic clk_i,
    input logic rst_ni,

    output logic psel_o,
    output logic penable_o,
    output logic pwrite_o,
    output logic [AddrW-1:0] paddr_o,
    output logic [DataW-1:0] pwdata_o,
    output logic [DataW/8-1:0] pstrb_o,
    output logic [2:0] pprot_o,
    input logic [DataW-1:0] prdata_i,
    input logic pready_i,
    input logic pslverr_i
);

  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [AddrW-1:0] paddr;
    logic [DataW-1:0] pwdata;
    logic [DataW/8-1:0] pstrb;
  } drive_t;

  int unsigned write_count = 0;
  int unsigned read_count = 0;
  int unsigned error_count = 0;
  int unsigned timeout_count = 0;
  int unsigned last_wait_cycles = 0;
  logic last_err = 1'b0;
  bit busy = 1'b0;
  drive_t drive_q = '0;

  assign psel_o = drive_q.psel;
  assign penable_o = drive_q.penable;
  assign pwrite_o = drive_q.pwrite;
  assign paddr_o = drive_q.paddr;
  assign pwdata_o = drive_q.pwdata;
  assign pstrb_o = drive_q.pstrb;
  assign pprot_o = '0;

  // sample the completer just before each edge, whatever order the simulator
  // resumes the task in
  clocking sample_cb @(posedge clk_i);
    input prdata_i;
    input pready_i;
    input pslverr_i;
  endclocking

  // the tasks hand their value to this one process, which writes it in the same time step.
  // A nonblocking write in the task itself gets a flag of its own at every inlined call
  // under Verilator, and all of them are tested at each edge, which slowed the system runs
  // several times over.
  drive_t drive_next = '0;
  int unsigned drive_count = 0;

  always @(drive_count) drive_q <= drive_next;

  task automatic drive(input drive_t value);
    drive_next = value;
    drive_count++;
  endtask

  // the bus goes idle at the falling edge after an access, unless another one
  // has started. Going idle at the rising edge would put two writes to the
  // outputs in one time step, which one of the simulators can reorder.
  always @(negedge clk_i) begin
    if (!busy && drive_q.psel) drive_q <= '0;
  end

  // one access, setup then access phase until PREADY
  task automatic transfer(input logic write, input logic [AddrW-1:0] addr,
                          input logic [DataW-1:0] wdata, input logic [DataW/8-1:0] strb,
                          output logic [DataW-1:0] rdata, output logic err);
    int unsigned waited;
    time start;
    drive_t value;

    while (busy) @(sample_cb);
    busy = 1'b1;

    // drive at once, so the next edge samples the setup phase; called at an edge,
    // the nonblocking write keeps the completer from seeing the new values early
    value.psel = 1'b1;
    value.penable = 1'b0;
    value.pwrite = write;
    value.paddr = addr;
    value.pwdata = write ? wdata : '0;
    value.pstrb = write ? strb : '0;
    drive(value);

    // the clocking event of the calling edge can still be pending, so wait for a later one
    start = $time;
    do @(sample_cb); while ($time == start);
    value.penable = 1'b1;
    drive(value);

    waited = 0;
    do begin
      @(sample_cb);
      if (!sample_cb.pready_i) waited++;
    end while (!sample_cb.pready_i && waited < TimeoutCycles);

    if (!sample_cb.pready_i) begin
      timeout_count++;
      $error("apb %s 0x%0h: no PREADY after %0d cycles", write ? "write" : "read", addr,
             TimeoutCycles);
      rdata = 'x;
      err   = 1'b1;
    end else begin
      rdata = sample_cb.prdata_i;
      err   = sample_cb.pslverr_i;
    end

    last_wait_cycles = waited;
    last_err = err;
    if (err) error_count++;
    if (write) write_count++;
    else read_count++;
    busy = 1'b0;
  endtask

  task automatic write(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                       input logic [DataW/8-1:0] strb = '1);
    logic [DataW-1:0] unused;
    logic err;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic write_err(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                           input logic [DataW/8-1:0] strb, output logic err);
    logic [DataW-1:0] unused;
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [AddrW-1:0] addr, output logic [DataW-1:0] data,
                      output logic err);
    transfer(1'b0, addr, '0, '0, data, err);
  endtask

  // completer side of the protocol
  always @(posedge clk_i) begin
    if (rst_ni && psel_o && penable_o) begin
      if ($isunknown(pready_i)) $error("apb: PREADY unknown in the access phase");
      else if (pready_i && $isunknown(pslverr_i)) $error("apb: PSLVERR unknown with PREADY");
      else if (pready_i && !pwrite_o && !pslverr_i && $isunknown(prdata_i))
        $error("apb: PRDATA unknown on a read of 0x%0h", paddr_o);
    end
  end

endmodule
