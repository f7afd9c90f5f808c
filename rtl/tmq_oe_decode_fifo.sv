// Software receive FIFO

module tmq_oe_decode_fifo
  import tmq_oe_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned DEPTH = CFG.software_depth,
    localparam int unsigned FREE_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    // The assertions sample the reset on the clock to disable themselves
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    input logic                 write_i,
    input logic [   WORD_W-1:0] write_data_i,
    input logic [SESSION_W-1:0] write_session_i,
    input logic                 write_last_i,
    input logic                 drop_i,

    output logic [FREE_W-1:0] free_o,

    output logic                 head_valid_o,
    output logic [SESSION_W-1:0] head_session_o,
    output logic [MSG_LEN_W-1:0] head_length_o,
    output logic [         31:0] head_data_o,
    input  logic                 pop_i
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam logic [PTR_W-1:0] PTR_LAST = PTR_W'(DEPTH - 1);
  localparam int unsigned MESSAGE_W = $clog2(MSG_MAX_WORDS + 1);
  localparam int unsigned HALVES_W = $clog2(2 * MSG_MAX_WORDS);
  localparam int unsigned PREFETCH = 2;

  typedef struct packed {
    logic [SESSION_W-1:0] session;
    logic [WORD_W-1:0]    data;
  } entry_t;

  // Write side
  logic   [    PTR_W-1:0] tail_q;
  logic   [    PTR_W-1:0] tail_next;
  logic   [    PTR_W-1:0] base_q;
  logic   [MESSAGE_W-1:0] partial_q;
  logic   [   FREE_W-1:0] used_q;
  logic   [   FREE_W-1:0] ready_q;

  // Store stage
  logic                   store_q;
  logic   [    PTR_W-1:0] store_address_q;
  logic   [   WORD_W-1:0] store_data_q;
  logic   [SESSION_W-1:0] store_session_q;
  logic                   store_publish_q;
  logic   [MESSAGE_W-1:0] store_words_q;
  logic   [SESSION_W-1:0] session_mem       [   DEPTH];

  // Read side
  logic                   fetch;
  logic   [    PTR_W-1:0] head_q;
  logic                   reading_q;
  logic   [   WORD_W-1:0] read_data;
  logic   [SESSION_W-1:0] read_session_q;
  entry_t                 prefetch          [PREFETCH];
  entry_t                 head_entry;
  logic                   near_head_q;
  logic                   near_tail_q;
  logic   [          1:0] near_count_q;
  logic                   entry_pop;
  logic                   half_q;
  logic   [ HALVES_W-1:0] left_q;
  logic   [SESSION_W-1:0] message_session_q;
  logic   [MSG_LEN_W-1:0] message_length_q;

  // Check the depth holds the longest message
  if (DEPTH < MSG_MAX_WORDS) begin : g_depth_check
    $error("tmq_oe_decode_fifo: software_depth must hold a message of 64 bytes");
  end

  // Reserve words as the decoder writes them
  assign tail_next = tail_q == PTR_LAST ? '0 : tail_q + 1'b1;
  assign free_o    = FREE_W'(DEPTH) - used_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q    <= '0;
      base_q    <= '0;
      partial_q <= '0;
      used_q    <= '0;
    end else begin
      if (drop_i) begin
        tail_q    <= base_q;
        partial_q <= '0;
      end else if (write_i) begin
        tail_q <= tail_next;
        if (write_last_i) begin
          base_q    <= tail_next;
          partial_q <= '0;
        end else begin
          partial_q <= partial_q + 1'b1;
        end
      end
      used_q <= used_q + FREE_W'(write_i) - FREE_W'(fetch) - (drop_i ? FREE_W'(partial_q) : '0);
    end
  end

  // Register the write in front of the RAM
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q         <= 1'b0;
      store_publish_q <= 1'b0;
    end else begin
      store_q         <= write_i;
      store_publish_q <= write_i && write_last_i;
    end
  end

  always_ff @(posedge clk) begin
    if (write_i) begin
      store_address_q <= tail_q;
      store_data_q    <= write_data_i;
      store_session_q <= write_session_i;
      store_words_q   <= partial_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (store_q) begin
      session_mem[store_address_q] <= store_session_q;
    end
  end

  tmq_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk    (clk),
      .we_i   (store_q),
      .waddr_i(store_address_q),
      .wdata_i(store_data_q),
      .re_i   (fetch),
      .raddr_i(head_q),
      .rdata_o(read_data)
  );

  // Fetch published words while a head register is free. Every entry takes two pops, so the
  // next one always lands before the current one is gone.
  assign fetch = ready_q != '0 && 32'(near_count_q) + 32'(reading_q) < PREFETCH;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= '0;
      head_q    <= '0;
      reading_q <= 1'b0;
    end else begin
      ready_q <= ready_q + (store_publish_q ? FREE_W'(store_words_q) : '0) - FREE_W'(fetch);
      if (fetch) begin
        head_q <= head_q == PTR_LAST ? '0 : head_q + 1'b1;
      end
      reading_q <= fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      read_session_q <= session_mem[head_q];
    end
  end

  // Fill the head registers
  assign entry_pop = pop_i && half_q;

  always_ff @(posedge clk) begin
    if (reading_q) begin
      prefetch[near_tail_q] <= '{session: read_session_q, data: read_data};
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      near_head_q  <= 1'b0;
      near_tail_q  <= 1'b0;
      near_count_q <= '0;
    end else begin
      near_head_q  <= near_head_q ^ entry_pop;
      near_tail_q  <= near_tail_q ^ reading_q;
      near_count_q <= near_count_q + 2'(reading_q) - 2'(entry_pop);
    end
  end

  // Pop by halves and follow the message at the head
  assign head_entry = prefetch[near_head_q];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      half_q            <= 1'b0;
      left_q            <= '0;
      message_session_q <= '0;
      message_length_q  <= '0;
    end else if (pop_i) begin
      half_q <= !half_q;
      if (left_q == '0) begin
        left_q            <= HALVES_W'(head_entry.data[MSG_LEN_W-1:2] - 1'b1);
        message_session_q <= head_entry.session;
        message_length_q  <= head_entry.data[MSG_LEN_W-1:0];
      end else begin
        left_q <= left_q - 1'b1;
      end
    end
  end

  assign head_valid_o   = near_count_q != '0;
  assign head_session_o = left_q == '0 ? head_entry.session : message_session_q;
  assign head_length_o  = left_q == '0 ? head_entry.data[MSG_LEN_W-1:0] : message_length_q;
  assign head_data_o    = half_q ? head_entry.data[63:32] : head_entry.data[31:0];

  // Never written past the room or popped empty
  assert property (@(posedge clk) disable iff (!rst_ni) write_i |-> used_q < FREE_W'(DEPTH))
  else $error("tmq_oe_decode_fifo: write into a full FIFO");

  assert property (@(posedge clk) disable iff (!rst_ni) pop_i |-> head_valid_o)
  else $error("tmq_oe_decode_fifo: pop from an empty FIFO");

  assert property (@(posedge clk) disable iff (!rst_ni) !(write_i && drop_i))
  else $error("tmq_oe_decode_fifo: write and drop in one cycle");

  assert property (@(posedge clk) disable iff (!rst_ni) 32'(used_q) <= DEPTH)
  else $error("tmq_oe_decode_fifo: more words held than the depth");

  assert property (@(posedge clk) disable iff (!rst_ni) 32'(ready_q) <= 32'(used_q))
  else $error("tmq_oe_decode_fifo: more words published than held");

  assert property (@(posedge clk) disable iff (!rst_ni) 32'(partial_q) < MSG_MAX_WORDS)
  else $error("tmq_oe_decode_fifo: message in progress longer than the longest message");

  // Whole messages only, so the head registers never run dry inside a message
  assert property (@(posedge clk) disable iff (!rst_ni) left_q != '0 |-> head_valid_o)
  else $error("tmq_oe_decode_fifo: head empty inside a message");

  assert property (@(posedge clk) disable iff (!rst_ni) 32'(near_count_q) <= PREFETCH)
  else $error("tmq_oe_decode_fifo: head registers overfilled");

endmodule
