// AXI4-Lite master

module tmq_axi_master
  import tmq_pkg::*;
(
    input logic   clk,
    input longint cycle_i,

    output logic        awvalid,
    input  logic        awready,
    output logic [11:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        wvalid,
    input  logic        wready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    input  logic        bvalid,
    output logic        bready,
    input  logic [ 1:0] bresp,
    output logic        arvalid,
    input  logic        arready,
    output logic [11:0] araddr,
    output logic [ 2:0] arprot,
    input  logic        rvalid,
    output logic        rready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  int unsigned timeout = 20000;
  int unsigned errors = 0;
  longint      last_write_cycle = -1;
  longint      last_read_cycle = -1;

  initial begin
    awvalid = 1'b0;
    awaddr  = '0;
    awprot  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    arprot  = '0;
    rready  = 1'b0;
  end

  // Accesses waiting for the driver processes
  typedef struct {
    logic [11:0] address;
    logic [31:0] data;
    int          ticket;
  } command_t;

  command_t        write_queue       [$];
  command_t        read_queue        [$];
  int              writes_issued = 0;
  int              writes_done = 0;
  int              reads_issued = 0;
  int              reads_done = 0;
  logic     [ 1:0] write_resp_of     [int];
  logic     [ 1:0] read_resp_of      [int];
  logic     [31:0] read_data_of      [int];

  // Drive writes one at a time
  initial begin
    command_t    command;
    int unsigned waited;
    forever begin
      while (write_queue.size() == 0) @(negedge clk);
      command = write_queue.pop_front();
      waited  = 0;
      awvalid = 1'b1;
      awaddr  = command.address;
      wvalid  = 1'b1;
      wdata   = command.data;
      wstrb   = 4'hF;
      bready  = 1'b1;

      // Address and data are taken together
      do begin
        @(posedge clk);
        waited++;
        if (awready != wready) begin
          errors++;
          $display("[%0d] ERROR awready and wready differ", cycle_i);
        end
      end while (!(awready && wready) && waited < timeout);
      last_write_cycle = cycle_i;
      @(negedge clk);
      awvalid = 1'b0;
      wvalid  = 1'b0;

      // Response
      while (!bvalid && waited < timeout) begin
        @(negedge clk);
        waited++;
      end
      @(posedge clk);
      write_resp_of[command.ticket] = bresp;
      if (waited >= timeout) begin
        errors++;
        write_resp_of[command.ticket] = 2'b11;
        $display("[%0d] ERROR write to 0x%03h timed out", cycle_i, command.address);
      end
      @(negedge clk);
      bready = 1'b0;
      writes_done++;
    end
  end

  // Drive reads one at a time
  initial begin
    command_t    command;
    int unsigned waited;
    forever begin
      while (read_queue.size() == 0) @(negedge clk);
      command = read_queue.pop_front();
      waited  = 0;
      arvalid = 1'b1;
      araddr  = command.address;
      rready  = 1'b1;
      do begin
        @(posedge clk);
        waited++;
      end while (!arready && waited < timeout);
      last_read_cycle = cycle_i;
      @(negedge clk);
      arvalid = 1'b0;

      while (!rvalid && waited < timeout) begin
        @(negedge clk);
        waited++;
      end
      @(posedge clk);
      read_data_of[command.ticket] = rdata;
      read_resp_of[command.ticket] = rresp;
      if (waited >= timeout) begin
        errors++;
        read_resp_of[command.ticket] = 2'b11;
        $display("[%0d] ERROR read of 0x%03h timed out", cycle_i, command.address);
      end
      @(negedge clk);
      rready = 1'b0;
      reads_done++;
    end
  end

  // Write one register; the handshake cycle is kept in last_write_cycle
  task automatic write(input logic [11:0] address, input logic [31:0] data,
                       output logic [1:0] resp);
    int ticket;
    ticket = writes_issued++;
    write_queue.push_back('{address: address, data: data, ticket: ticket});
    while (writes_done <= ticket) @(negedge clk);
    resp = write_resp_of[ticket];
    write_resp_of.delete(ticket);
  endtask

  // Read one register
  task automatic read(input logic [11:0] address, output logic [31:0] data,
                      output logic [1:0] resp);
    int ticket;
    ticket = reads_issued++;
    read_queue.push_back('{address: address, data: '0, ticket: ticket});
    while (reads_done <= ticket) @(negedge clk);
    data = read_data_of[ticket];
    resp = read_resp_of[ticket];
    read_data_of.delete(ticket);
    read_resp_of.delete(ticket);
  endtask

  // Write and expect OKAY
  task automatic write_ok(input logic [11:0] address, input logic [31:0] data);
    logic [1:0] resp;
    write(address, data, resp);
    if (resp != RESP_OKAY) begin
      errors++;
      $display("[%0d] ERROR write 0x%08h to 0x%03h answered %0d", cycle_i, data, address, resp);
    end
  endtask

  // Read and expect OKAY
  task automatic read_ok(input logic [11:0] address, output logic [31:0] data);
    logic [1:0] resp;
    read(address, data, resp);
    if (resp != RESP_OKAY) begin
      errors++;
      $display("[%0d] ERROR read of 0x%03h answered %0d", cycle_i, address, resp);
    end
  endtask

  // Fill the staging window field by field
  task automatic write_window(input record_t rec);
    logic [31:0] fields[21];
    fields = '{
        32'(rec.mode),
        32'(rec.source),
        32'(rec.band_count),
        rec.half_spread,
        rec.skew,
        rec.widen,
        rec.base_size,
        rec.soft_limit,
        rec.hard_limit,
        rec.lot,
        rec.band_edge[0],
        rec.band_edge[1],
        rec.band_edge[2],
        rec.tick[0],
        rec.tick[1],
        rec.tick[2],
        rec.tick[3],
        rec.collar,
        rec.threshold,
        32'(rec.token_depth),
        32'(rec.token_shift)
    };
    for (int f = 0; f < 21; f++) write_ok(REG_W_MODE + 12'(f * 4), fields[f]);
  endtask

  // Poll STATUS until no command runs
  task automatic wait_not_busy();
    logic [31:0] status;
    int unsigned polls = 0;
    do begin
      read_ok(REG_STATUS, status);
      polls++;
    end while (status[STATUS_BUSY] && polls < 2000);
    if (status[STATUS_BUSY]) begin
      errors++;
      $display("[%0d] ERROR STATUS busy never cleared", cycle_i);
    end
  endtask

  // Stage one record and wait for its slices to land
  task automatic stage(input int unsigned instrument, input record_t rec);
    write_window(rec);
    write_ok(REG_STAGE, 32'(instrument));
    wait_not_busy();
  endtask

  // Stage without waiting, returning the response
  task automatic stage_nowait(input int unsigned instrument, input record_t rec,
                              output logic [1:0] resp);
    write_window(rec);
    write(REG_STAGE, 32'(instrument), resp);
  endtask

  // Commit staged records; returns the handshake cycle
  task automatic commit(output longint handshake_cycle);
    write_ok(REG_COMMIT, 32'd1);
    handshake_cycle = last_write_cycle;
  endtask

  // Set or clear the kill; returns the handshake cycle
  task automatic kill(input bit value, output longint handshake_cycle);
    write_ok(REG_KILL, 32'(value));
    handshake_cycle = last_write_cycle;
  endtask

  // Load a position through the fill path
  task automatic pos_load(input int unsigned instrument, input logic signed [31:0] value);
    write_ok(REG_POS_VALUE, value);
    write_ok(REG_POS_LOAD, 32'(instrument));
    wait_not_busy();
  endtask

  // Read a position back
  task automatic pos_read(input int unsigned instrument, output logic signed [31:0] value);
    logic [31:0] status;
    int unsigned polls = 0;
    write_ok(REG_POS_READ, 32'(instrument));
    do begin
      read_ok(REG_STATUS, status);
      polls++;
    end while (!status[STATUS_POS_VALID] && polls < 200);
    if (!status[STATUS_POS_VALID]) begin
      errors++;
      $display("[%0d] ERROR position read-back never became valid", cycle_i);
    end
    read_ok(REG_POS_VALUE, value);
  endtask

  // Read every counter
  task automatic read_counters(output logic [31:0] counters[COUNTERS]);
    for (int c = 0; c < int'(COUNTERS); c++) begin
      read_ok(REG_COUNTER_BASE + 12'(c * 4), counters[c]);
    end
  endtask

endmodule
