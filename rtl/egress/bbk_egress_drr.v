// Deficit round robin of the egress scheduler: class table, two serve sets, active FIFO and the decision.
module bbk_egress_drr #(
    parameter JOBS  = 64,
    parameter SLOTS = 1024
) (
    clk,
    rst,
    job_frame,
    e2_valid,
    e2_class,
    e2_id,
    e2_length,
    e2_strand,
    e2_credit,
    link_wr_en,
    set0_rd_id,
    set1_rd_id,
    link0_rd_data,
    link1_rd_data,
    room,
    hold,
    detach,
    purge_class,
    purge_enq_strand,
    walk_count,
    walk_deq,
    walk_head0,
    walk_head1,
    take,
    take_id,
    take_length,
    take_class,
    take_last,
    drr_idle
);

  `include "bbk_defs.vh"

  localparam SLOT_IDX_W = $clog2(SLOTS);
  localparam JOB_IDX_W = $clog2(JOBS);
  localparam CLASSES = JOBS + 1;
  localparam CLASS_W = $clog2(CLASSES);
  localparam [CLASS_W-1:0] NOJOB_CLASS = JOBS[CLASS_W-1:0];
  localparam ID_W = SLOT_IDX_W + 2;
  localparam LIST_COUNT_W = $clog2(2 * SLOTS + 32 + 1);
  localparam DEF_W = QUANTUM_W + 2;
  localparam FIFO_W = $clog2(CLASSES + 1);
  localparam [FIFO_W-1:0] FIFO_LAST = CLASSES[FIFO_W-1:0] - 1'b1;
  localparam LINK_W = ID_W + FLEN_W;

  input wire clk;
  input wire rst;
  input wire [JOBS*JOB_FRAME_W-1:0] job_frame;
  input wire e2_valid;
  input wire [CLASS_W-1:0] e2_class;
  input wire [ID_W-1:0] e2_id;
  input wire [FLEN_W-1:0] e2_length;
  input wire e2_strand;
  input wire [QUANTUM_W-1:0] e2_credit;
  output wire link_wr_en;
  output wire [ID_W-1:0] set0_rd_id;
  output wire [ID_W-1:0] set1_rd_id;
  input wire [LINK_W-1:0] link0_rd_data;
  input wire [LINK_W-1:0] link1_rd_data;
  input wire room;  // the offer pipeline can take a decision
  input wire hold;  // a purge holds the decision
  input wire detach;  // pulse: detach the purge class
  input wire [CLASS_W-1:0] purge_class;
  input wire purge_enq_strand;
  output wire [LIST_COUNT_W-1:0] walk_count;
  output wire walk_deq;
  output wire [ID_W-1:0] walk_head0;
  output wire [ID_W-1:0] walk_head1;
  output wire take;
  output wire [ID_W-1:0] take_id;
  output wire [FLEN_W-1:0] take_length;
  output wire [CLASS_W-1:0] take_class;
  output wire take_last;  // the take leaves its class with nothing waiting
  output wire drr_idle;

  integer next_set;
  integer fate_set;
  integer valid_set;
  integer state_set;
  integer table_class;
  integer head_class;
  integer active_class;

  // CLASS TABLE
  reg [LIST_COUNT_W-1:0] table_count_reg[0:CLASSES-1];
  reg [CLASSES-1:0] table_deq_reg;
  reg [DEF_W-1:0] table_deficit_reg[0:CLASSES-1];
  reg [ID_W-1:0] table_head_id_reg[0:2*CLASSES-1];  // [2 * class + strand]
  reg [FLEN_W-1:0] table_head_length_reg[0:2*CLASSES-1];
  reg [CLASSES-1:0] active_reg;

  // SERVE SETS
  reg [1:0] set_valid_reg;
  reg [CLASS_W-1:0] set_class_reg[0:1];
  reg [LIST_COUNT_W-1:0] set_count_reg[0:1];
  reg [1:0] set_deq_reg;
  reg [DEF_W-1:0] set_deficit_reg[0:1];  // d
  reg [DEF_W-1:0] set_renew_reg[0:1];  // dc, the deficit with one more credit
  reg [QUANTUM_W-1:0] set_credit_reg[0:1];
  reg [1:0] set_fresh_reg;
  reg [ID_W-1:0] set_head_id_reg[0:3];  // [2 * set + strand]
  reg [FLEN_W-1:0] set_head_length_reg[0:3];
  reg [ID_W-1:0] set_pop_id_reg[0:1];
  reg [FLEN_W-1:0] set_pop_length_reg[0:1];
  reg [1:0] set_refill_reg;  // the link read of the last pop returns now
  reg [1:0] set_refill_strand_reg;
  reg current_reg;

  // ACTIVE FIFO
  reg [CLASS_W-1:0] fifo_reg[0:CLASSES-1];
  reg [FIFO_W-1:0] fifo_head_reg;
  reg [FIFO_W-1:0] fifo_tail_reg;
  reg [FIFO_W-1:0] fifo_count_reg;

  wire fifo_empty = (fifo_count_reg == {FIFO_W{1'b0}});
  wire [CLASS_W-1:0] fifo_class = fifo_reg[fifo_head_reg];

  assign set0_rd_id = set_pop_id_reg[0];
  assign set1_rd_id = set_pop_id_reg[1];

  function [DEF_W-1:0] class_credit;
    input [CLASS_W-1:0] class_id;
    begin
      if (class_id == NOJOB_CLASS) begin
        class_credit = {{(DEF_W - QUANTUM_W) {1'b0}}, NOJOB_CREDIT};
      end else begin
        class_credit = {
          {(DEF_W - QUANTUM_W) {1'b0}}, job_frame[JOB_FRAME_W*class_id[JOB_IDX_W-1:0]+F_CREDIT+:QUANTUM_W]
        };
      end
    end
  endfunction

  // E2 TARGET
  // The count is read where the class is, before a pop of this cycle, so the
  // link write enable never waits for the decision.
  wire [1:0] e2_hit;
  assign e2_hit[0] = e2_valid & set_valid_reg[0] & (set_class_reg[0] == e2_class);
  assign e2_hit[1] = e2_valid & set_valid_reg[1] & (set_class_reg[1] == e2_class);
  wire e2_in_table = e2_valid & ~(|e2_hit);
  wire [LIST_COUNT_W-1:0] e2_count = e2_hit[0] ? set_count_reg[0] :
      (e2_hit[1] ? set_count_reg[1] : table_count_reg[e2_class]);
  wire e2_activate = e2_in_table & ~active_reg[e2_class];
  wire [LIST_COUNT_W-1:0] e2_count_plus = e2_count + 1'b1;

  assign link_wr_en = e2_valid & (e2_count >= 2);

  // DECISION
  wire current = current_reg;
  wire next = ~current_reg;
  wire [1:0] ready;
  assign ready[0] = set_valid_reg[0] & (set_count_reg[0] != {LIST_COUNT_W{1'b0}});
  assign ready[1] = set_valid_reg[1] & (set_count_reg[1] != {LIST_COUNT_W{1'b0}});
  wire alone = ~ready[next] & fifo_empty;
  wire go = room & ~hold;

  wire [DEF_W-1:0] pop_length[0:1];
  wire [DEF_W:0] minus_deficit[0:1];  // d - L
  wire [DEF_W:0] minus_renew[0:1];  // dc - L
  wire [DEF_W:0] minus_next[0:1];  // dc + credit - L
  wire [DEF_W-1:0] renew_plus[0:1];  // dc + credit

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_arith
      assign pop_length[g] = {{(DEF_W - FLEN_W) {1'b0}}, set_pop_length_reg[g]};
      assign minus_deficit[g] = {1'b0, set_deficit_reg[g]} - {1'b0, pop_length[g]};
      assign minus_renew[g] = {1'b0, set_renew_reg[g]} - {1'b0, pop_length[g]};
      assign minus_next[g] = {1'b0, set_renew_reg[g]} + {{(DEF_W - QUANTUM_W + 1) {1'b0}}, set_credit_reg[g]} -
          {1'b0, pop_length[g]};
      assign renew_plus[g] = set_renew_reg[g] + {{(DEF_W - QUANTUM_W) {1'b0}}, set_credit_reg[g]};
    end
  endgenerate

  wire current_covers = ~minus_deficit[current][DEF_W];
  wire take_current = go & ready[current] & (set_fresh_reg[current] | current_covers | alone);
  wire take_next = go & ~take_current & ready[next];
  wire [1:0] pop;
  assign pop[0] = current ? take_next : take_current;
  assign pop[1] = current ? take_current : take_next;
  wire popper = take_next ? next : current;
  wire renew = alone & ~set_fresh_reg[current] & ~current_covers;

  assign take = take_current | take_next;
  assign take_id = set_pop_id_reg[popper];
  assign take_length = set_pop_length_reg[popper];
  assign take_class = set_class_reg[popper];
  assign take_last = (pop[0] & (set_count_reg[0] == 1) & ~e2_hit[0]) | (pop[1] & (set_count_reg[1] == 1) & ~e2_hit[1]);

  // SET NEXT STATE
  // Each set's class after this cycle's pop, refill and E2 link, before the
  // set is written back, kept or refilled.
  reg [LIST_COUNT_W-1:0] count_next[0:1];
  reg [1:0] deq_next;
  reg [ID_W-1:0] head_id_next[0:3];
  reg [FLEN_W-1:0] head_length_next[0:3];
  reg [DEF_W-1:0] deficit_next[0:1];
  reg [DEF_W-1:0] renew_next[0:1];
  reg [1:0] refill_next;
  reg [1:0] refill_strand_next;
  wire [LINK_W-1:0] link_rd_data[0:1];
  assign link_rd_data[0] = link0_rd_data;
  assign link_rd_data[1] = link1_rd_data;

  always @(*) begin
    for (next_set = 0; next_set < 2; next_set = next_set + 1) begin
      count_next[next_set] = set_count_reg[next_set] - {{(LIST_COUNT_W - 1) {1'b0}}, pop[next_set]} +
          {{(LIST_COUNT_W - 1) {1'b0}}, e2_hit[next_set]};
      deq_next[next_set] = set_deq_reg[next_set] ^ pop[next_set];
      head_id_next[2*next_set] = set_head_id_reg[2*next_set];
      head_id_next[2*next_set+1] = set_head_id_reg[2*next_set+1];
      head_length_next[2*next_set] = set_head_length_reg[2*next_set];
      head_length_next[2*next_set+1] = set_head_length_reg[2*next_set+1];
      if (set_refill_reg[next_set]) begin
        head_id_next[2*next_set+set_refill_strand_reg[next_set]] = link_rd_data[next_set][FLEN_W+:ID_W];
        head_length_next[2*next_set+set_refill_strand_reg[next_set]] = link_rd_data[next_set][0+:FLEN_W];
      end
      // a link into an empty strand, or behind the head popped now
      if (e2_hit[next_set] && ((set_count_reg[next_set] <= 1) || (pop[next_set] && (set_count_reg[next_set] == 2))))
          begin
        head_id_next[2*next_set+e2_strand] = e2_id;
        head_length_next[2*next_set+e2_strand] = e2_length;
      end
      refill_next[next_set] = pop[next_set] & (set_count_reg[next_set] >= 3);
      refill_strand_next[next_set] = set_deq_reg[next_set];
      deficit_next[next_set] = set_deficit_reg[next_set];
      renew_next[next_set] = set_renew_reg[next_set];
      if (pop[next_set]) begin
        if ((next_set[0] == current) && renew) begin
          deficit_next[next_set] = minus_renew[next_set][DEF_W] ? {DEF_W{1'b0}} : minus_renew[next_set][DEF_W-1:0];
          renew_next[next_set] = minus_renew[next_set][DEF_W] ? {{(DEF_W - QUANTUM_W) {1'b0}},
                                                                   set_credit_reg[next_set]} :
              minus_next[next_set][DEF_W-1:0];
        end else begin
          deficit_next[next_set] = minus_deficit[next_set][DEF_W] ? {DEF_W{1'b0}} : minus_deficit[next_set][DEF_W-1:0];
          renew_next[next_set] = minus_deficit[next_set][DEF_W] ? {{(DEF_W - QUANTUM_W) {1'b0}},
                                                                     set_credit_reg[next_set]} :
              minus_renew[next_set][DEF_W-1:0];
        end
      end
    end
  end

  // SET FATES
  // A turn that ends leaves its class in its set as the next set when the FIFO
  // is empty, and otherwise writes it back and queues it, or clears it when it
  // has nothing left. An E2 link of the class in this cycle keeps it backlogged.
  wire ended = take_next & set_valid_reg[current];
  wire ended_backlogged = (count_next[current] != {LIST_COUNT_W{1'b0}});
  wire ended_stays = ended & ended_backlogged & fifo_empty;

  // A turn that ends because its class has nothing ready loses the deficit,
  // even when a link of the class lands in that cycle, so a class whose frames
  // arrive just in time cannot gather a credit for every short turn.
  wire ended_empty = ended & (set_count_reg[current] == {LIST_COUNT_W{1'b0}});
  wire [DEF_W-1:0] kept_deficit = ended_empty ? {DEF_W{1'b0}} : set_deficit_reg[current];
  wire [DEF_W-1:0] stay_deficit = ended_empty ? {{(DEF_W - QUANTUM_W) {1'b0}}, set_credit_reg[current]} :
      set_renew_reg[current];
  wire [DEF_W-1:0] stay_renew = ended_empty ? {{(DEF_W - QUANTUM_W - 1) {1'b0}}, set_credit_reg[current], 1'b0} :
      renew_plus[current];
  reg [1:0] write_back;  // to the table and the FIFO, still active
  reg [1:0] clear;  // to the table with nothing left
  reg [1:0] detached;
  reg [1:0] vacate;

  always @(*) begin
    for (fate_set = 0; fate_set < 2; fate_set = fate_set + 1) begin
      write_back[fate_set] = 1'b0;
      clear[fate_set] = 1'b0;
      detached[fate_set] = detach & set_valid_reg[fate_set] & (set_class_reg[fate_set] == purge_class);
      if (detached[fate_set]) begin
        clear[fate_set] = 1'b0;
      end else if (ended && (fate_set[0] == current)) begin
        write_back[fate_set] = ended_backlogged & ~fifo_empty;
        clear[fate_set] = ~ended_backlogged;
      end else if (set_valid_reg[fate_set] && !pop[fate_set] && (count_next[fate_set] == {LIST_COUNT_W{1'b0}})) begin
        clear[fate_set] = 1'b1;
      end
      vacate[fate_set] = write_back[fate_set] | clear[fate_set] | detached[fate_set];
    end
  end

  // LOADS
  // One load a cycle: the FIFO head, or else a class that E2 makes active. A
  // class at the FIFO head with nothing waiting leaves the FIFO unloaded.
  wire [1:0] free = ~set_valid_reg | vacate;
  wire head_in_e2 = e2_in_table & (e2_class == fifo_class);
  wire [LIST_COUNT_W-1:0] head_table_count = table_count_reg[fifo_class];
  wire [LIST_COUNT_W-1:0] head_count = head_table_count + {{(LIST_COUNT_W - 1) {1'b0}}, head_in_e2};
  wire fifo_turn = ~fifo_empty & (|free) & ~detach;
  wire fifo_drop = fifo_turn & (head_count == {LIST_COUNT_W{1'b0}});
  wire fifo_load = fifo_turn & ~fifo_drop;
  wire direct_load = e2_activate & fifo_empty & (|free);
  wire fifo_push_e2 = e2_activate & ~direct_load;
  wire ended_push = |write_back;
  wire fifo_pop = fifo_turn;
  wire load = fifo_load | direct_load;

  // the set that is current next, before a load
  wire keep_current = set_valid_reg[current] & ~vacate[current];
  wire keep_next = set_valid_reg[next] & ~vacate[next];
  reg current_next;
  reg load_set;

  always @(*) begin
    if (take_next) begin
      current_next = next;
    end else if (!keep_current && keep_next) begin
      current_next = next;
    end else begin
      current_next = current;
    end
    load_set = free[current_next] ? current_next : ~current_next;
  end

  // LOAD WORD
  wire [DEF_W-1:0] load_credit = fifo_load ? class_credit(fifo_class) : {{(DEF_W - QUANTUM_W) {1'b0}}, e2_credit};
  reg [LIST_COUNT_W-1:0] load_count;
  reg load_deq;
  reg [ID_W-1:0] load_head_id[0:1];
  reg [FLEN_W-1:0] load_head_length[0:1];
  reg [DEF_W-1:0] load_deficit;

  always @(*) begin
    if (fifo_load) begin
      load_count = head_count;
      load_deq = table_deq_reg[fifo_class];
      load_head_id[0] = table_head_id_reg[{fifo_class, 1'b0}];
      load_head_id[1] = table_head_id_reg[{fifo_class, 1'b1}];
      load_head_length[0] = table_head_length_reg[{fifo_class, 1'b0}];
      load_head_length[1] = table_head_length_reg[{fifo_class, 1'b1}];
      load_deficit = table_deficit_reg[fifo_class];
      if (head_in_e2 && (head_table_count <= 1)) begin
        load_head_id[e2_strand] = e2_id;
        load_head_length[e2_strand] = e2_length;
      end
    end else begin
      load_count = {{(LIST_COUNT_W - 1) {1'b0}}, 1'b1};
      load_deq = e2_strand;
      load_head_id[0] = e2_id;
      load_head_id[1] = e2_id;
      load_head_length[0] = e2_length;
      load_head_length[1] = e2_length;
      load_deficit = {DEF_W{1'b0}};
    end
  end

  wire [  DEF_W-1:0] load_plus_one = load_deficit + load_credit;
  wire [  DEF_W-1:0] load_plus_two = load_deficit + {load_credit[DEF_W-2:0], 1'b0};
  wire [CLASS_W-1:0] load_class = fifo_load ? fifo_class : e2_class;

  // SET REGISTERS
  always @(posedge clk) begin
    if (rst) begin
      set_valid_reg <= 2'b00;
      set_refill_reg <= 2'b00;
      current_reg <= 1'b0;
    end else begin
      current_reg <= current_next;
      for (valid_set = 0; valid_set < 2; valid_set = valid_set + 1) begin
        if (load && (load_set == valid_set[0])) begin
          set_valid_reg[valid_set]  <= 1'b1;
          set_refill_reg[valid_set] <= 1'b0;
        end else if (vacate[valid_set]) begin
          set_valid_reg[valid_set]  <= 1'b0;
          set_refill_reg[valid_set] <= 1'b0;
        end else begin
          set_refill_reg[valid_set] <= refill_next[valid_set];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (state_set = 0; state_set < 2; state_set = state_set + 1) begin
      if (load && (load_set == state_set[0])) begin
        set_class_reg[state_set] <= load_class;
        set_count_reg[state_set] <= load_count;
        set_deq_reg[state_set] <= load_deq;
        set_deficit_reg[state_set] <= load_plus_one;
        set_renew_reg[state_set] <= load_plus_two;
        set_credit_reg[state_set] <= load_credit[QUANTUM_W-1:0];
        set_fresh_reg[state_set] <= 1'b1;
        set_head_id_reg[2*state_set] <= load_head_id[0];
        set_head_id_reg[2*state_set+1] <= load_head_id[1];
        set_head_length_reg[2*state_set] <= load_head_length[0];
        set_head_length_reg[2*state_set+1] <= load_head_length[1];
        set_pop_id_reg[state_set] <= load_head_id[load_deq];
        set_pop_length_reg[state_set] <= load_head_length[load_deq];
      end else begin
        set_count_reg[state_set] <= count_next[state_set];
        set_deq_reg[state_set] <= deq_next[state_set];
        set_head_id_reg[2*state_set] <= head_id_next[2*state_set];
        set_head_id_reg[2*state_set+1] <= head_id_next[2*state_set+1];
        set_head_length_reg[2*state_set] <= head_length_next[2*state_set];
        set_head_length_reg[2*state_set+1] <= head_length_next[2*state_set+1];
        set_pop_id_reg[state_set] <= head_id_next[2*state_set+deq_next[state_set]];
        set_pop_length_reg[state_set] <= head_length_next[2*state_set+deq_next[state_set]];
        set_refill_strand_reg[state_set] <= refill_strand_next[state_set];
        if (ended_stays && (state_set[0] == current)) begin
          set_deficit_reg[state_set] <= stay_deficit;
          set_renew_reg[state_set]   <= stay_renew;
          set_fresh_reg[state_set]   <= 1'b1;
        end else begin
          set_deficit_reg[state_set] <= deficit_next[state_set];
          set_renew_reg[state_set]   <= renew_next[state_set];
          if (pop[state_set]) begin
            set_fresh_reg[state_set] <= 1'b0;
          end
        end
      end
    end
  end

  // TABLE WRITES
  always @(posedge clk) begin
    if (rst) begin
      for (table_class = 0; table_class < CLASSES; table_class = table_class + 1) begin
        table_count_reg[table_class]   <= {LIST_COUNT_W{1'b0}};
        table_deficit_reg[table_class] <= {DEF_W{1'b0}};
      end
      table_deq_reg <= {CLASSES{1'b0}};
    end else begin
      for (table_class = 0; table_class < CLASSES; table_class = table_class + 1) begin
        if ((write_back[0] || clear[0] || detached[0]) && (set_class_reg[0] == table_class[CLASS_W-1:0])) begin
          table_count_reg[table_class] <= write_back[0] ? count_next[0] : {LIST_COUNT_W{1'b0}};
          table_deficit_reg[table_class] <= write_back[0] ? kept_deficit : {DEF_W{1'b0}};
          table_deq_reg[table_class] <= detached[0] ? purge_enq_strand : deq_next[0];
        end else if ((write_back[1] || clear[1] || detached[1]) && (set_class_reg[1] == table_class[CLASS_W-1:0])) begin
          table_count_reg[table_class] <= write_back[1] ? count_next[1] : {LIST_COUNT_W{1'b0}};
          table_deficit_reg[table_class] <= write_back[1] ? kept_deficit : {DEF_W{1'b0}};
          table_deq_reg[table_class] <= detached[1] ? purge_enq_strand : deq_next[1];
        end else if (detach && (purge_class == table_class[CLASS_W-1:0])) begin
          table_count_reg[table_class] <= {LIST_COUNT_W{1'b0}};
          table_deficit_reg[table_class] <= {DEF_W{1'b0}};
          table_deq_reg[table_class] <= purge_enq_strand;
        end else if (e2_in_table && (e2_class == table_class[CLASS_W-1:0])) begin
          table_count_reg[table_class] <= e2_count_plus;
        end
      end
    end
  end

  // Head words are written only where a count says so, and need no reset.
  always @(posedge clk) begin
    for (head_class = 0; head_class < CLASSES; head_class = head_class + 1) begin
      if (write_back[0] && (set_class_reg[0] == head_class[CLASS_W-1:0])) begin
        table_head_id_reg[2*head_class] <= head_id_next[0];
        table_head_id_reg[2*head_class+1] <= head_id_next[1];
        table_head_length_reg[2*head_class] <= head_length_next[0];
        table_head_length_reg[2*head_class+1] <= head_length_next[1];
      end else if (write_back[1] && (set_class_reg[1] == head_class[CLASS_W-1:0])) begin
        table_head_id_reg[2*head_class] <= head_id_next[2];
        table_head_id_reg[2*head_class+1] <= head_id_next[3];
        table_head_length_reg[2*head_class] <= head_length_next[2];
        table_head_length_reg[2*head_class+1] <= head_length_next[3];
      end else if (e2_in_table && (e2_class == head_class[CLASS_W-1:0]) && (table_count_reg[head_class] <= 1)) begin
        table_head_id_reg[2*head_class+e2_strand] <= e2_id;
        table_head_length_reg[2*head_class+e2_strand] <= e2_length;
      end
    end
  end

  // ACTIVE BITS
  always @(posedge clk) begin
    if (rst) begin
      active_reg <= {CLASSES{1'b0}};
    end else begin
      for (active_class = 0; active_class < CLASSES; active_class = active_class + 1) begin
        if (e2_activate && (e2_class == active_class[CLASS_W-1:0])) begin
          active_reg[active_class] <= 1'b1;
        end else if ((clear[0] || detached[0]) && (set_class_reg[0] == active_class[CLASS_W-1:0])) begin
          active_reg[active_class] <= 1'b0;
        end else if ((clear[1] || detached[1]) && (set_class_reg[1] == active_class[CLASS_W-1:0])) begin
          active_reg[active_class] <= 1'b0;
        end else if (fifo_drop && (fifo_class == active_class[CLASS_W-1:0])) begin
          active_reg[active_class] <= 1'b0;
        end
      end
    end
  end

  // FIFO
  // An ended turn is pushed ahead of a class that E2 makes active in the same
  // cycle. A class is in the FIFO at most once, so it never overflows.
  wire [CLASS_W-1:0] ended_class = set_class_reg[current];
  wire [ FIFO_W-1:0] tail_plus_one = (fifo_tail_reg == FIFO_LAST) ? {FIFO_W{1'b0}} : fifo_tail_reg + 1'b1;

  always @(posedge clk) begin
    if (ended_push) begin
      fifo_reg[fifo_tail_reg] <= ended_class;
    end
    if (fifo_push_e2) begin
      fifo_reg[ended_push?tail_plus_one : fifo_tail_reg] <= e2_class;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      fifo_head_reg  <= {FIFO_W{1'b0}};
      fifo_tail_reg  <= {FIFO_W{1'b0}};
      fifo_count_reg <= {FIFO_W{1'b0}};
    end else begin
      if (fifo_pop) begin
        fifo_head_reg <= (fifo_head_reg == FIFO_LAST) ? {FIFO_W{1'b0}} : fifo_head_reg + 1'b1;
      end
      if (ended_push && fifo_push_e2) begin
        fifo_tail_reg <= (tail_plus_one == FIFO_LAST) ? {FIFO_W{1'b0}} : tail_plus_one + 1'b1;
      end else if (ended_push || fifo_push_e2) begin
        fifo_tail_reg <= tail_plus_one;
      end
      fifo_count_reg <= fifo_count_reg + {{(FIFO_W - 1) {1'b0}}, ended_push} +
          {{(FIFO_W - 1) {1'b0}}, fifo_push_e2} - {{(FIFO_W - 1) {1'b0}}, fifo_pop};
    end
  end

  // DETACH
  wire [1:0] purge_in_set;
  assign purge_in_set[0] = set_valid_reg[0] & (set_class_reg[0] == purge_class);
  assign purge_in_set[1] = set_valid_reg[1] & (set_class_reg[1] == purge_class);
  assign walk_count = purge_in_set[0] ? set_count_reg[0] :
      (purge_in_set[1] ? set_count_reg[1] : table_count_reg[purge_class]);
  assign walk_deq = purge_in_set[0] ? set_deq_reg[0] : (purge_in_set[1] ? set_deq_reg[1] : table_deq_reg[purge_class]);
  assign walk_head0 = purge_in_set[0] ? set_head_id_reg[0] :
      (purge_in_set[1] ? set_head_id_reg[2] : table_head_id_reg[{purge_class, 1'b0}]);
  assign walk_head1 = purge_in_set[0] ? set_head_id_reg[1] :
      (purge_in_set[1] ? set_head_id_reg[3] : table_head_id_reg[{purge_class, 1'b1}]);

  assign drr_idle = ~(|set_valid_reg) & fifo_empty;

endmodule
