module tb_lanes;

  `include "bbk_defs.vh"

  localparam LANES = 4;  // lanes of each line instance, the BLOCK of gen.py
  localparam LINE_W = LANES * 32;
  localparam LINE_COUNT_W = $clog2(LANES + 1);
  localparam PART_LANES = 16;  // lanes of the partial-line converter, PART_LANES of gen.py
  localparam PART_W = PART_LANES * 32;
  localparam PART_COUNT_W = $clog2(PART_LANES + 1);
  localparam VALID_PERCENT = 85;
  localparam RESET_CYCLES = 4;
  localparam MID_RESET_CYCLE = 20011;
  localparam MID_RESET_LENGTH = 3;
  localparam REPORT_LIMIT = 20;

  // CLOCK AND RESET
  logic clk;
  logic rst;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    rst = 1'b1;
    cycle = 0;
  end

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bit reset_at(int unsigned at);
    return (at < RESET_CYCLES) || (at >= MID_RESET_CYCLE && at < MID_RESET_CYCLE + MID_RESET_LENGTH);
  endfunction

  // rst for the coming posedge
  always @(negedge clk) rst <= reset_at(cycle + 1);

  // RESULTS
  int passed;
  int failed;

  initial begin
    passed = 0;
    failed = 0;
  end

  function automatic void check(string what, int index, logic [LINE_W-1:0] got,
                                logic [LINE_W-1:0] expected);
    if (got === expected) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) begin
        $display("FAIL %s vector %0d: got %h expected %h", what, index, got, expected);
      end
    end
  endfunction

  function automatic void check_part(string what, int index, logic [PART_W-1:0] got,
                                     logic [PART_W-1:0] expected);
    if (got === expected) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) begin
        $display("FAIL %s line %0d: got %h expected %h", what, index, got, expected);
      end
    end
  endfunction

  function automatic void fail(string message);
    failed++;
    if (failed <= REPORT_LIMIT) $display("FAIL %s at cycle %0d", message, cycle);
  endfunction

  // VECTORS
  string outdir;
  int alu_count;
  int cvt_in_count;
  int cvt_out_count;
  int part_count;
  logic [ALU_MODE_W-1:0] alu_mode[];
  logic [31:0] alu_a[];
  logic [31:0] alu_b[];
  logic [31:0] alu_result[];
  logic alu_sat[];
  logic [3:0] in_type[];
  logic in_exact[];
  logic [SCALE_W-1:0] in_scale[];
  logic [31:0] in_data[];
  logic [31:0] in_result[];
  logic in_sat[];
  logic [3:0] out_type[];
  logic out_exact[];
  logic [SCALE_W-1:0] out_scale[];
  logic [31:0] out_data[];
  logic [31:0] out_result[];
  logic [3:0] part_type[];
  logic part_exact[];
  logic [SCALE_W-1:0] part_scale[];
  logic [PART_COUNT_W-1:0] part_elements[];
  logic [PART_W-1:0] part_line[];
  logic [PART_W-1:0] part_result[];
  logic part_sat[];

  function automatic int open_vectors(string name, int multiple, output int count);
    int fd;
    fd = $fopen({outdir, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", outdir, name);
    if ($fscanf(fd, "%d\n", count) != 1 || count <= 0 || count % multiple != 0) begin
      $fatal(1, "bad vector count in %s", name);
    end
    return fd;
  endfunction

  task automatic load_vectors();
    int fd;
    int fields;
    logic [31:0] word;

    fd = open_vectors("alu.txt", LANES, alu_count);
    alu_mode = new[alu_count];
    alu_a = new[alu_count];
    alu_b = new[alu_count];
    alu_result = new[alu_count];
    alu_sat = new[alu_count];
    for (int i = 0; i < alu_count; i++) begin
      fields = $fscanf(fd, "%h %h %h %h %h\n", alu_mode[i], alu_a[i], alu_b[i], alu_result[i],
                       alu_sat[i]);
      if (fields != 5) $fatal(1, "alu.txt line %0d unparsed", i + 2);
    end
    $fclose(fd);

    fd = open_vectors("cvt_in.txt", LANES, cvt_in_count);
    in_type = new[cvt_in_count];
    in_exact = new[cvt_in_count];
    in_scale = new[cvt_in_count];
    in_data = new[cvt_in_count];
    in_result = new[cvt_in_count];
    in_sat = new[cvt_in_count];
    for (int i = 0; i < cvt_in_count; i++) begin
      fields = $fscanf(fd, "%h %h %h %h %h %h\n", in_type[i], in_exact[i], in_scale[i], in_data[i],
                       in_result[i], in_sat[i]);
      if (fields != 6) $fatal(1, "cvt_in.txt line %0d unparsed", i + 2);
    end
    $fclose(fd);

    fd = open_vectors("cvt_out.txt", LANES, cvt_out_count);
    out_type = new[cvt_out_count];
    out_exact = new[cvt_out_count];
    out_scale = new[cvt_out_count];
    out_data = new[cvt_out_count];
    out_result = new[cvt_out_count];
    for (int i = 0; i < cvt_out_count; i++) begin
      fields = $fscanf(fd, "%h %h %h %h %h\n", out_type[i], out_exact[i], out_scale[i],
                       out_data[i], out_result[i]);
      if (fields != 5) $fatal(1, "cvt_out.txt line %0d unparsed", i + 2);
    end
    $fclose(fd);

    fd = open_vectors("cvt_in_part.txt", 1, part_count);
    part_type = new[part_count];
    part_exact = new[part_count];
    part_scale = new[part_count];
    part_elements = new[part_count];
    part_line = new[part_count];
    part_result = new[part_count];
    part_sat = new[part_count];
    for (int i = 0; i < part_count; i++) begin
      fields = $fscanf(fd, "%h %h %h %h", part_type[i], part_exact[i], part_scale[i],
                       part_elements[i]);
      for (int lane = 0; lane < PART_LANES; lane++) begin
        fields += $fscanf(fd, "%h", word);
        part_line[i][32*lane+:32] = word;
      end
      for (int lane = 0; lane < PART_LANES; lane++) begin
        fields += $fscanf(fd, "%h", word);
        part_result[i][32*lane+:32] = word;
      end
      fields += $fscanf(fd, "%h\n", part_sat[i]);
      if (fields != 5 + 2 * PART_LANES) $fatal(1, "cvt_in_part.txt line %0d unparsed", i + 2);
    end
    $fclose(fd);
  endtask

  // Scalar instances take the vectors lane-major, so neighbours come from
  // different blocks and the mode or controls change between cycles.
  function automatic int scalar_index(int position, int count);
    return (position % LANES) * (count / LANES) + position / LANES;
  endfunction

  function automatic bit want_issue();
    // always issue in the first cycle after a reset
    return reset_at(cycle) || ($urandom_range(99) < VALID_PERCENT);
  endfunction

  // DEVICES UNDER TEST
  logic                  alu_in_valid;
  logic [ALU_MODE_W-1:0] alu_in_mode;
  logic [          31:0] alu_in_a;
  logic [          31:0] alu_in_b;
  logic                  alu_out_valid;
  logic [          31:0] alu_out_result;
  logic                  alu_out_sat;

  bbk_lane_alu u_alu (
      .clk       (clk),
      .rst       (rst),
      .in_valid  (alu_in_valid),
      .in_mode   (alu_in_mode),
      .in_a      (alu_in_a),
      .in_b      (alu_in_b),
      .out_valid (alu_out_valid),
      .out_result(alu_out_result),
      .out_sat   (alu_out_sat)
  );

  logic                  vec_in_valid;
  logic [ALU_MODE_W-1:0] vec_in_mode;
  logic [    LINE_W-1:0] vec_in_a;
  logic [    LINE_W-1:0] vec_in_b;
  logic                  vec_out_valid;
  logic [    LINE_W-1:0] vec_out_result;
  logic                  vec_out_sat;

  bbk_lane_alu_vec #(
      .LANES(LANES)
  ) u_alu_vec (
      .clk       (clk),
      .rst       (rst),
      .in_valid  (vec_in_valid),
      .in_mode   (vec_in_mode),
      .in_a      (vec_in_a),
      .in_b      (vec_in_b),
      .out_valid (vec_out_valid),
      .out_result(vec_out_result),
      .out_sat   (vec_out_sat)
  );

  logic               cin_in_valid;
  logic [        3:0] cin_in_type;
  logic               cin_in_exact;
  logic [SCALE_W-1:0] cin_in_scale;
  logic [       31:0] cin_in_data;
  logic               cin_out_valid;
  logic [       31:0] cin_out_data;
  logic               cin_out_sat;

  bbk_cvt_in u_cvt_in (
      .clk      (clk),
      .rst      (rst),
      .in_valid (cin_in_valid),
      .in_type  (cin_in_type),
      .in_exact (cin_in_exact),
      .in_scale (cin_in_scale),
      .in_data  (cin_in_data),
      .out_valid(cin_out_valid),
      .out_data (cin_out_data),
      .out_sat  (cin_out_sat)
  );

  logic               lin_in_valid;
  logic [        3:0] lin_in_type;
  logic               lin_in_exact;
  logic [SCALE_W-1:0] lin_in_scale;
  logic [ LINE_W-1:0] lin_in_line;
  logic               lin_out_valid;
  logic [ LINE_W-1:0] lin_out_line;
  logic               lin_out_sat;

  bbk_cvt_in_line #(
      .LANES(LANES)
  ) u_cvt_in_line (
      .clk      (clk),
      .rst      (rst),
      .in_valid (lin_in_valid),
      .in_type  (lin_in_type),
      .in_exact (lin_in_exact),
      .in_scale (lin_in_scale),
      .in_count (LINE_COUNT_W'(LANES)),
      .in_line  (lin_in_line),
      .out_valid(lin_out_valid),
      .out_line (lin_out_line),
      .out_sat  (lin_out_sat)
  );

  logic                    part_in_valid;
  logic [             3:0] part_in_type;
  logic                    part_in_exact;
  logic [     SCALE_W-1:0] part_in_scale;
  logic [PART_COUNT_W-1:0] part_in_count;
  logic [      PART_W-1:0] part_in_line;
  logic                    part_out_valid;
  logic [      PART_W-1:0] part_out_line;
  logic                    part_out_sat;

  bbk_cvt_in_line #(
      .LANES(PART_LANES)
  ) u_cvt_in_part (
      .clk      (clk),
      .rst      (rst),
      .in_valid (part_in_valid),
      .in_type  (part_in_type),
      .in_exact (part_in_exact),
      .in_scale (part_in_scale),
      .in_count (part_in_count),
      .in_line  (part_in_line),
      .out_valid(part_out_valid),
      .out_line (part_out_line),
      .out_sat  (part_out_sat)
  );

  logic               cout_in_valid;
  logic [        3:0] cout_in_type;
  logic               cout_in_exact;
  logic [SCALE_W-1:0] cout_in_scale;
  logic [       31:0] cout_in_data;
  logic               cout_out_valid;
  logic [       31:0] cout_out_data;

  bbk_cvt_out u_cvt_out (
      .clk      (clk),
      .rst      (rst),
      .in_valid (cout_in_valid),
      .in_type  (cout_in_type),
      .in_exact (cout_in_exact),
      .in_scale (cout_in_scale),
      .in_data  (cout_in_data),
      .out_valid(cout_out_valid),
      .out_data (cout_out_data)
  );

  logic               lout_in_valid;
  logic [        3:0] lout_in_type;
  logic               lout_in_exact;
  logic [SCALE_W-1:0] lout_in_scale;
  logic [ LINE_W-1:0] lout_in_line;
  logic               lout_out_valid;
  logic [ LINE_W-1:0] lout_out_line;

  bbk_cvt_out_line #(
      .LANES(LANES)
  ) u_cvt_out_line (
      .clk      (clk),
      .rst      (rst),
      .in_valid (lout_in_valid),
      .in_type  (lout_in_type),
      .in_exact (lout_in_exact),
      .in_scale (lout_in_scale),
      .in_line  (lout_in_line),
      .out_valid(lout_out_valid),
      .out_line (lout_out_line)
  );

  // STREAM STATE
  // Each stream keeps the positions it has issued and their issue cycles. A
  // reset drops what is in flight and the stream resumes at the oldest one.
  localparam STREAMS = 7;
  localparam S_ALU = 0;
  localparam S_VEC = 1;
  localparam S_CIN = 2;
  localparam S_LIN = 3;
  localparam S_COUT = 4;
  localparam S_LOUT = 5;
  localparam S_PART = 6;

  int stream_next[STREAMS];
  int stream_total[STREAMS];
  int stream_pending[STREAMS][$];
  int unsigned stream_issued[STREAMS][$];

  function automatic bit stream_done(bit [2:0] stream);
    return stream_next[stream] >= stream_total[stream] && stream_pending[stream].size() == 0;
  endfunction

  // Takes the oldest issued position at an output, or -1 if none is due.
  function automatic int stream_retire(bit [2:0] stream, string what, int latency);
    int position;
    int unsigned issued;
    if (stream_pending[stream].size() == 0) begin
      fail({what, " output with nothing in flight"});
      return -1;
    end
    position = stream_pending[stream].pop_front();
    issued   = stream_issued[stream].pop_front();
    if (cycle - issued != latency) begin
      fail($sformatf("%s latency %0d", what, cycle - issued));
    end
    return position;
  endfunction

  // Returns the position to issue this cycle, or -1 for an idle cycle.
  function automatic int stream_issue(bit [2:0] stream);
    int position;
    if (reset_at(cycle + 1)) begin
      if (stream_pending[stream].size() != 0) stream_next[stream] = stream_pending[stream][0];
      stream_pending[stream].delete();
      stream_issued[stream].delete();
      return -1;
    end
    if (stream_next[stream] >= stream_total[stream] || !want_issue()) return -1;
    position = stream_next[stream];
    stream_next[stream]++;
    stream_pending[stream].push_back(position);
    stream_issued[stream].push_back(cycle);
    return position;
  endfunction

  // SCALAR ALU
  always @(negedge clk) begin
    int position;
    int index;
    if (alu_out_valid && !rst) begin
      position = stream_retire(S_ALU, "alu", ALU_LATENCY);
      if (position >= 0) begin
        index = scalar_index(position, alu_count);
        check("alu", index, LINE_W'({alu_out_sat, alu_out_result}),
              LINE_W'({alu_sat[index], alu_result[index]}));
      end
    end
    position = stream_issue(S_ALU);
    alu_in_valid <= (position >= 0);
    alu_in_mode <= ALU_MODE_W'($urandom);
    alu_in_a <= $urandom;
    alu_in_b <= $urandom;
    if (position >= 0) begin
      index = scalar_index(position, alu_count);
      alu_in_mode <= alu_mode[index];
      alu_in_a <= alu_a[index];
      alu_in_b <= alu_b[index];
    end
  end

  // ALU LINE
  always @(negedge clk) begin
    int block;
    logic [LINE_W-1:0] expected;
    logic expected_sat;
    if (vec_out_valid && !rst) begin
      block = stream_retire(S_VEC, "alu_vec", ALU_LATENCY);
      if (block >= 0) begin
        expected_sat = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          expected[32*lane+:32] = alu_result[LANES*block+lane];
          expected_sat |= alu_sat[LANES*block+lane];
        end
        check("alu_vec", LANES * block, vec_out_result, expected);
        check("alu_vec sat", LANES * block, LINE_W'(vec_out_sat), LINE_W'(expected_sat));
      end
    end
    block = stream_issue(S_VEC);
    vec_in_valid <= (block >= 0);
    vec_in_mode <= ALU_MODE_W'($urandom);
    if (block >= 0) begin
      vec_in_mode <= alu_mode[LANES*block];
      for (int lane = 0; lane < LANES; lane++) begin
        vec_in_a[32*lane+:32] <= alu_a[LANES*block+lane];
        vec_in_b[32*lane+:32] <= alu_b[LANES*block+lane];
      end
    end
  end

  // SCALAR INPUT CONVERTER
  always @(negedge clk) begin
    int position;
    int index;
    logic [31:0] data;
    if (cin_out_valid && !rst) begin
      position = stream_retire(S_CIN, "cvt_in", CVT_IN_LATENCY);
      if (position >= 0) begin
        index = scalar_index(position, cvt_in_count);
        check("cvt_in", index, LINE_W'({cin_out_sat, cin_out_data}),
              LINE_W'({in_sat[index], in_result[index]}));
      end
    end
    position = stream_issue(S_CIN);
    cin_in_valid <= (position >= 0);
    if (position >= 0) begin
      index = scalar_index(position, cvt_in_count);
      data  = in_data[index];
      // the upper half of a 16-bit element must be ignored
      if (in_type[index] == BBK_TYPE_BF16 || in_type[index] == BBK_TYPE_FP16) begin
        data[31:16] = 16'($urandom);
      end
      cin_in_type  <= in_type[index];
      cin_in_exact <= in_exact[index];
      cin_in_scale <= in_scale[index];
      cin_in_data  <= data;
    end
  end

  // INPUT CONVERTER LINE
  always @(negedge clk) begin
    int block;
    int first;
    logic [LINE_W-1:0] expected;
    logic [LINE_W-1:0] line;
    logic expected_sat;
    if (lin_out_valid && !rst) begin
      block = stream_retire(S_LIN, "cvt_in_line", CVT_IN_LATENCY);
      if (block >= 0) begin
        expected_sat = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          expected[32*lane+:32] = in_result[LANES*block+lane];
          expected_sat |= in_sat[LANES*block+lane];
        end
        check("cvt_in_line", LANES * block, lin_out_line, expected);
        check("cvt_in_line sat", LANES * block, LINE_W'(lin_out_sat), LINE_W'(expected_sat));
      end
    end
    block = stream_issue(S_LIN);
    lin_in_valid <= (block >= 0);
    if (block >= 0) begin
      first = LANES * block;
      line  = {LANES{$urandom}};
      for (int lane = 0; lane < LANES; lane++) begin
        if (in_type[first] == BBK_TYPE_BF16 || in_type[first] == BBK_TYPE_FP16) begin
          line[16*lane+:16] = in_data[first+lane][15:0];
        end else begin
          line[32*lane+:32] = in_data[first+lane];
        end
      end
      lin_in_type  <= in_type[first];
      lin_in_exact <= in_exact[first];
      lin_in_scale <= in_scale[first];
      lin_in_line  <= line;
    end
  end

  // PARTIAL INPUT CONVERTER LINE
  // Lanes past the element count carry zero bytes or another beat, and a
  // 16-bit line carries a random upper half.
  always @(negedge clk) begin
    int line;
    logic [PART_W-1:0] data;
    if (part_out_valid && !rst) begin
      line = stream_retire(S_PART, "cvt_in_part", CVT_IN_LATENCY);
      if (line >= 0) begin
        check_part("cvt_in_part", line, part_out_line, part_result[line]);
        check_part("cvt_in_part sat", line, PART_W'(part_out_sat), PART_W'(part_sat[line]));
      end
    end
    line = stream_issue(S_PART);
    part_in_valid <= (line >= 0);
    part_in_count <= PART_COUNT_W'($urandom);
    if (line >= 0) begin
      data = {PART_LANES{$urandom}};
      for (int lane = 0; lane < PART_LANES; lane++) begin
        if (part_type[line] == BBK_TYPE_BF16 || part_type[line] == BBK_TYPE_FP16) begin
          data[16*lane+:16] = part_line[line][32*lane+:16];
        end else begin
          data[32*lane+:32] = part_line[line][32*lane+:32];
        end
      end
      part_in_type  <= part_type[line];
      part_in_exact <= part_exact[line];
      part_in_scale <= part_scale[line];
      part_in_count <= part_elements[line];
      part_in_line  <= data;
    end
  end

  // SCALAR OUTPUT CONVERTER
  always @(negedge clk) begin
    int position;
    int index;
    if (cout_out_valid && !rst) begin
      position = stream_retire(S_COUT, "cvt_out", CVT_OUT_LATENCY);
      if (position >= 0) begin
        index = scalar_index(position, cvt_out_count);
        check("cvt_out", index, LINE_W'(cout_out_data), LINE_W'(out_result[index]));
      end
    end
    position = stream_issue(S_COUT);
    cout_in_valid <= (position >= 0);
    if (position >= 0) begin
      index = scalar_index(position, cvt_out_count);
      cout_in_type  <= out_type[index];
      cout_in_exact <= out_exact[index];
      cout_in_scale <= out_scale[index];
      cout_in_data  <= out_data[index];
    end
  end

  // OUTPUT CONVERTER LINE
  always @(negedge clk) begin
    int block;
    int first;
    logic [LINE_W-1:0] expected;
    if (lout_out_valid && !rst) begin
      block = stream_retire(S_LOUT, "cvt_out_line", CVT_OUT_LATENCY);
      if (block >= 0) begin
        first = LANES * block;
        expected = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (out_type[first] == BBK_TYPE_BF16 || out_type[first] == BBK_TYPE_FP16) begin
            expected[16*lane+:16] = out_result[first+lane][15:0];
          end else begin
            expected[32*lane+:32] = out_result[first+lane];
          end
        end
        check("cvt_out_line", first, lout_out_line, expected);
      end
    end
    block = stream_issue(S_LOUT);
    lout_in_valid <= (block >= 0);
    if (block >= 0) begin
      first = LANES * block;
      lout_in_type  <= out_type[first];
      lout_in_exact <= out_exact[first];
      lout_in_scale <= out_scale[first];
      for (int lane = 0; lane < LANES; lane++) begin
        lout_in_line[32*lane+:32] <= out_data[first+lane];
      end
    end
  end

  // VALID DURING AND JUST AFTER RESET
  always @(negedge clk) begin
    if (rst && (alu_out_valid || vec_out_valid || cin_out_valid || lin_out_valid ||
                cout_out_valid || lout_out_valid || part_out_valid)) begin
      fail("output valid during reset");
    end
  end

  // SEQUENCE
  int unsigned watchdog;

  initial begin
    alu_in_valid  = 1'b0;
    vec_in_valid  = 1'b0;
    cin_in_valid  = 1'b0;
    lin_in_valid  = 1'b0;
    cout_in_valid = 1'b0;
    lout_in_valid = 1'b0;
    part_in_valid = 1'b0;
    if (!$value$plusargs("outdir=%s", outdir)) $fatal(1, "+outdir=<folder> is required");
    load_vectors();
    stream_total[S_ALU] = alu_count;
    stream_total[S_VEC] = alu_count / LANES;
    stream_total[S_CIN] = cvt_in_count;
    stream_total[S_LIN] = cvt_in_count / LANES;
    stream_total[S_COUT] = cvt_out_count;
    stream_total[S_LOUT] = cvt_out_count / LANES;
    stream_total[S_PART] = part_count;
    watchdog = 2 * (alu_count + cvt_in_count + cvt_out_count) + 1000;
    $display("tb_lanes: %0d ALU, %0d cvt_in and %0d cvt_out vectors, %0d partial lines", alu_count,
             cvt_in_count, cvt_out_count, part_count);

    while (!(stream_done(S_ALU) && stream_done(S_VEC) && stream_done(S_CIN) &&
             stream_done(S_LIN) && stream_done(S_COUT) && stream_done(S_LOUT) &&
             stream_done(S_PART))) begin
      @(negedge clk);
    end
    repeat (ALU_LATENCY + 2) @(negedge clk);
    if (cycle <= MID_RESET_CYCLE + MID_RESET_LENGTH) fail("stream ended before the mid-traffic reset");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_lanes failed");
    $finish;
  end

  always @(posedge clk) begin
    if (watchdog != 0 && cycle > watchdog) begin
      fail("watchdog");
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "tb_lanes watchdog expired at cycle %0d", cycle);
    end
  end

endmodule
