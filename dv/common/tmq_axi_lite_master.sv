// AXI4-Lite master for the testbenches

module tmq_axi_lite_master (
    input logic   clk,
    input longint cycle_i,
    input logic   start_i,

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
  localparam logic [1:0] RESP_TIMEOUT = 2'b11;

  // Marks an access whose response a reset took away; EXOKAY never comes from an AXI4-Lite slave
  localparam logic [1:0] RESP_ABANDONED = 2'b01;

  int unsigned timeout = 20000;
  int unsigned errors = 0;

  // Hold the next access until start_i is high, so that it is offered in that very cycle
  bit          write_on_start = 1'b0;
  bit          read_on_start = 1'b0;

  // Accesses that wait for a response, and requests to give them up after a reset
  bit          write_waiting = 1'b0;
  bit          read_waiting = 1'b0;
  bit          write_abandon = 1'b0;
  bit          read_abandon = 1'b0;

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

  typedef struct {
    logic [11:0] address;
    logic [31:0] data;
    int          ticket;
  } access_t;

  access_t        write_queue          [$];
  access_t        read_queue           [$];
  int             writes_issued = 0;
  int             writes_done = 0;
  int             reads_issued = 0;
  int             reads_done = 0;
  logic    [ 1:0] write_resp_of        [int];
  longint         write_offer_cycle_of [int];
  longint         write_cycle_of       [int];
  longint         response_cycle_of    [int];
  logic    [ 1:0] read_resp_of         [int];
  logic    [31:0] read_data_of         [int];
  longint         read_cycle_of        [int];
  longint         last_read_cycle = -1;

  // Drive writes one at a time, address and data together
  initial begin
    access_t     access;
    int unsigned waited;
    forever begin
      while (write_queue.size() == 0 || (write_on_start && !start_i)) @(negedge clk);
      access = write_queue.pop_front();
      write_on_start = 1'b0;
      write_offer_cycle_of[access.ticket] = cycle_i;
      waited = 0;
      awvalid = 1'b1;
      awaddr = access.address;
      wvalid = 1'b1;
      wdata = access.data;
      wstrb = 4'hF;
      bready = 1'b1;
      do begin
        @(posedge clk);
        waited++;
      end while (!(awready && wready) && waited < timeout);
      if (awready != wready) begin
        errors++;
        $display("[%0d] ERROR awready and wready differ at the write handshake", cycle_i);
      end
      write_cycle_of[access.ticket] = cycle_i;
      @(negedge clk);
      awvalid = 1'b0;
      wvalid = 1'b0;

      // Response
      write_waiting = 1'b1;
      while (!bvalid && waited < timeout && !write_abandon) begin
        @(negedge clk);
        waited++;
      end
      write_waiting = 1'b0;
      @(posedge clk);
      write_resp_of[access.ticket] = bresp;
      response_cycle_of[access.ticket] = cycle_i;
      if (write_abandon) begin
        write_abandon = 1'b0;
        write_resp_of[access.ticket] = RESP_ABANDONED;
      end else if (waited >= timeout) begin
        errors++;
        write_resp_of[access.ticket] = RESP_TIMEOUT;
        $display("[%0d] ERROR write to 0x%03h timed out", cycle_i, access.address);
      end
      @(negedge clk);
      bready = 1'b0;
      writes_done++;
    end
  end

  // Drive reads one at a time
  initial begin
    access_t     access;
    int unsigned waited;
    forever begin
      while (read_queue.size() == 0 || (read_on_start && !start_i)) @(negedge clk);
      access = read_queue.pop_front();
      read_on_start = 1'b0;
      waited = 0;
      arvalid = 1'b1;
      araddr = access.address;
      rready = 1'b1;
      do begin
        @(posedge clk);
        waited++;
      end while (!arready && waited < timeout);
      read_cycle_of[access.ticket] = cycle_i;
      last_read_cycle = cycle_i;
      @(negedge clk);
      arvalid = 1'b0;

      read_waiting = 1'b1;
      while (!rvalid && waited < timeout && !read_abandon) begin
        @(negedge clk);
        waited++;
      end
      read_waiting = 1'b0;
      @(posedge clk);
      read_data_of[access.ticket] = rdata;
      read_resp_of[access.ticket] = rresp;
      if (read_abandon) begin
        read_abandon = 1'b0;
        read_resp_of[access.ticket] = RESP_ABANDONED;
      end else if (waited >= timeout) begin
        errors++;
        read_resp_of[access.ticket] = RESP_TIMEOUT;
        $display("[%0d] ERROR read of 0x%03h timed out", cycle_i, access.address);
      end
      @(negedge clk);
      rready = 1'b0;
      reads_done++;
    end
  end

  // Queue a write and return its ticket for write_wait
  function automatic int write_start(logic [11:0] address, logic [31:0] data);
    int ticket;
    ticket = writes_issued++;
    write_queue.push_back('{address: address, data: data, ticket: ticket});
    return ticket;
  endfunction

  // Wait for the response of a queued write
  task automatic write_wait(input int ticket, output logic [1:0] resp);
    while (writes_done <= ticket) @(negedge clk);
    resp = write_resp_of[ticket];
  endtask

  // Write one register and wait for the response
  task automatic write(input logic [11:0] address, input logic [31:0] data,
                       output logic [1:0] resp);
    write_wait(write_start(address, data), resp);
  endtask

  // Queue a read and return its ticket for read_wait
  function automatic int read_start(logic [11:0] address);
    int ticket;
    ticket = reads_issued++;
    read_queue.push_back('{address: address, data: '0, ticket: ticket});
    return ticket;
  endfunction

  // Wait for the data of a queued read
  task automatic read_wait(input int ticket, output logic [31:0] data, output logic [1:0] resp);
    while (reads_done <= ticket) @(negedge clk);
    data = read_data_of[ticket];
    resp = read_resp_of[ticket];
  endtask

  // Read one register
  task automatic read(input logic [11:0] address, output logic [31:0] data,
                      output logic [1:0] resp);
    read_wait(read_start(address), data, resp);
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

  // Give up the responses that a reset has taken away; call with reset low
  function automatic void abandon();
    write_abandon = write_waiting;
    read_abandon  = read_waiting;
  endfunction

  // No access queued or running
  function automatic bit idle();
    return writes_done == writes_issued && reads_done == reads_issued;
  endfunction

endmodule
