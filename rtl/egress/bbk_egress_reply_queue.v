// Reply queue of one egress port, with the spent marks that a purge leaves on it.
module bbk_egress_reply_queue (
    clk,
    rst,
    push_valid,
    push_index,
    push_purged,
    requeue_valid,
    requeue_index,
    pop,
    head_valid,
    head_index,
    head_spent,
    head_owed,
    purge_start,
    purge_counting,
    purged_entry,
    start_count,
    arrival_count
);

  localparam ENTRIES = 32;
  localparam INDEX_W = 5;
  localparam COUNT_W = INDEX_W + 1;

  input wire clk;
  input wire rst;
  input wire push_valid;
  input wire [INDEX_W-1:0] push_index;
  input wire push_purged;  // a reply of the purged job other than a NACK
  input wire requeue_valid;
  input wire [INDEX_W-1:0] requeue_index;
  input wire pop;
  output wire head_valid;
  output wire [INDEX_W-1:0] head_index;
  output wire head_spent;  // leaves without a link and returns its pool entry
  output wire head_owed;  // its discard is still to be counted
  input wire purge_start;
  input wire purge_counting;  // the purge has not yet offered its count
  input wire [ENTRIES-1:0] purged_entry;  // the side table holds a reply of the purged job there
  output reg [COUNT_W-1:0] start_count;  // entries marked by the last purge start
  output wire arrival_count;

  integer head_entry;
  integer store_entry;
  integer mark_entry;
  integer bit_index;
  integer spent_entry;

  // STORAGE
  // Every pool entry is in the queue at most once, so 32 places never fill,
  // even with a push and a requeue in one cycle.
  reg [INDEX_W*ENTRIES-1:0] store_reg;
  reg [INDEX_W-1:0] head_reg;
  reg [INDEX_W-1:0] tail_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [INDEX_W-1:0] head_data;

  always @(*) begin
    head_data = {INDEX_W{1'b0}};
    for (head_entry = 0; head_entry < ENTRIES; head_entry = head_entry + 1) begin
      head_data = head_data | ({INDEX_W{head_reg == head_entry[INDEX_W-1:0]}} & store_reg[INDEX_W*head_entry+:INDEX_W]);
    end
  end

  assign head_valid = (count_reg != {COUNT_W{1'b0}});
  assign head_index = head_data;

  wire [INDEX_W-1:0] second_place = tail_reg + 1'b1;
  wire [INDEX_W-1:0] requeue_place = push_valid ? second_place : tail_reg;

  always @(posedge clk) begin
    for (store_entry = 0; store_entry < ENTRIES; store_entry = store_entry + 1) begin
      if (push_valid && (tail_reg == store_entry[INDEX_W-1:0])) begin
        store_reg[INDEX_W*store_entry+:INDEX_W] <= push_index;
      end else if (requeue_valid && (requeue_place == store_entry[INDEX_W-1:0])) begin
        store_reg[INDEX_W*store_entry+:INDEX_W] <= requeue_index;
      end
    end
  end

  wire [COUNT_W-1:0] push_count = {{(COUNT_W - 1) {1'b0}}, push_valid} + {{(COUNT_W - 1) {1'b0}}, requeue_valid};

  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {INDEX_W{1'b0}};
      tail_reg  <= {INDEX_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
      tail_reg  <= tail_reg + push_count[INDEX_W-1:0];
      count_reg <= count_reg + push_count - {{(COUNT_W - 1) {1'b0}}, pop};
    end
  end

  // SPENT MARKS
  // Replies of the purged job are marked where they wait, so the purge need
  // not wait for them to reach E1, which pops only in cycles without a record.
  // The queue never pops in the purge's first cycle (the reply queue hold),
  // so the marks taken there need no compare with the head.
  // A mark made before the purge offers its count is counted there. One made
  // later is owed, and counted as an E1 discard when the entry leaves.
  reg [ENTRIES-1:0] in_queue_reg;
  reg [ENTRIES-1:0] spent_reg;
  reg [ENTRIES-1:0] owed_reg;
  reg [ENTRIES-1:0] popped;
  reg [ENTRIES-1:0] start_mark;
  reg [COUNT_W-1:0] start_total;

  wire push_mark = push_valid & push_purged;

  always @(*) begin
    for (mark_entry = 0; mark_entry < ENTRIES; mark_entry = mark_entry + 1) begin
      popped[mark_entry] = pop & (head_data == mark_entry[INDEX_W-1:0]);
    end
    start_mark  = {ENTRIES{purge_start}} & in_queue_reg & purged_entry & ~spent_reg;
    start_total = {COUNT_W{1'b0}};
    for (bit_index = 0; bit_index < ENTRIES; bit_index = bit_index + 1) begin
      start_total = start_total + {{(COUNT_W - 1) {1'b0}}, start_mark[bit_index]};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      in_queue_reg <= {ENTRIES{1'b0}};
      spent_reg <= {ENTRIES{1'b0}};
      owed_reg <= {ENTRIES{1'b0}};
      start_count <= {COUNT_W{1'b0}};
    end else begin
      for (spent_entry = 0; spent_entry < ENTRIES; spent_entry = spent_entry + 1) begin
        if ((push_valid && (push_index == spent_entry[INDEX_W-1:0])) ||
            (requeue_valid && (requeue_index == spent_entry[INDEX_W-1:0]))) begin
          in_queue_reg[spent_entry] <= 1'b1;
        end else if (popped[spent_entry]) begin
          in_queue_reg[spent_entry] <= 1'b0;
        end
        if (popped[spent_entry]) begin
          spent_reg[spent_entry] <= 1'b0;
          owed_reg[spent_entry]  <= 1'b0;
        end else if (start_mark[spent_entry] || (push_mark && (push_index == spent_entry[INDEX_W-1:0]))) begin
          spent_reg[spent_entry] <= 1'b1;
          owed_reg[spent_entry]  <= ~purge_counting;
        end
      end
      start_count <= start_total;
    end
  end

  assign head_spent = spent_reg[head_data];
  assign head_owed = owed_reg[head_data];
  assign arrival_count = push_mark & purge_counting;

endmodule
