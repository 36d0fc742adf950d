// -----------------------------------------------------------------------------
// iv_bank_data.sv : B4 to B6 data array, fill buffer and ECC
// -----------------------------------------------------------------------------

module iv_bank_data
  import iv_pkg::*;
  import iv_bank_pkg::*;
#(
    parameter int BANK_INDEX = 0,
    parameter int NUM_WAYS   = 16,
    parameter int NUM_MSHRS  = 16,
    parameter int NUM_SETS   = 256
) (
    input logic clk,
    input logic rst_n,

    // fill buffer reads for a drain or snoop data write now in B2 and B3
    input logic              b2_fill_read,
    input logic              b3_fill_read,
    // entry numbers are carried at full width, small builds use fewer bits
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MSHR_W-1:0] b2_fill_entry,
    input logic [MSHR_W-1:0] b3_fill_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              b3_fill_poison,
    input logic [BEAT_W-1:0] b3_write_data,

    // stage B4 from the decide stage
    input data_op_t b4_data_op,
    input rsp_op_t  b4_rsp_op,

    // fill buffer writes: memory read data first, then snoop data
    input  logic           fill_valid,
    input  iv_fill_beat_t  fill,
    input  logic           snoop_valid,
    input  iv_snoop_data_t snoop_data,
    output logic           snoop_ready,

    // image of a new overflow bucket, written into its entry's fill buffer
    input  logic              image_valid,
    input  logic [MSHR_W-1:0] image_entry,
    // the key, value and key width of the request are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  iv_req_beat_t      image_req,
    /* verilator lint_on UNUSEDSIGNAL */
    // a whole host line, whose beats are the request data of two flits
    input  logic              image_io,
    output logic              image_room,
    output logic              image_we,
    output logic [MSHR_W-1:0] image_we_entry,

    // responses
    output logic         rsp_push,
    output iv_rsp_beat_t rsp_beat,

    // bucket and atomic reads, and their late rewrite of whole beats
    output logic                      rmw_valid,
    output logic                      rmw_beat,
    output logic [        BEAT_W-1:0] rmw_data,
    output logic [WORDS_PER_BEAT-1:0] rmw_double,
    input  logic                      late_we,
    // sets and ways are carried at full width, small builds use fewer bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         SET_W-1:0] late_set,
    input  logic [         WAY_W-1:0] late_way,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      late_beat,
    input  logic [       DCODE_W-1:0] late_code,

    // victim lines into the write-back buffer
    output logic              wb_we,
    output logic [  WB_W-1:0] wb_index,
    output logic              wb_beat,
    output logic [BEAT_W-1:0] wb_data,
    output logic              wb_poison,

    // error event
    output logic          err_valid,
    output iv_err_event_t err_event,

    // scrub queue feed and scrub read data
    output logic                      corrected_valid,
    output logic [   LINE_ADDR_W-1:0] corrected_line,
    output logic [         WAY_W-1:0] corrected_way,
    output logic [        BEAT_W-1:0] read_data,
    output logic [WORDS_PER_BEAT-1:0] read_uncorr,

    // error injection
    input  logic [DCODE_W-1:0] inject_flip,
    output logic               array_write
);

  localparam int SET_BITS = $clog2(NUM_SETS);
  localparam int WAY_BITS = $clog2(NUM_WAYS);
  localparam int ENTRY_BITS = $clog2(NUM_MSHRS);
  localparam int DATA_DEPTH = NUM_SETS * NUM_WAYS * BEATS_PER_LINE;
  localparam int DATA_ADDR_W = $clog2(DATA_DEPTH);
  localparam int FILL_DEPTH = NUM_MSHRS * BEATS_PER_LINE;
  localparam int FILL_ADDR_W = $clog2(FILL_DEPTH);
  localparam int FILL_W = BEAT_W + 1;

  // ===========================================================================
  // Fill buffer
  // ===========================================================================
  logic                   fb_we;
  logic [FILL_ADDR_W-1:0] fb_waddr;
  logic [     FILL_W-1:0] fb_wdata;
  logic                   fb_re;
  logic [FILL_ADDR_W-1:0] fb_raddr;
  logic [     FILL_W-1:0] fb_rdata;

  // ---------------------------------------------------------------------------
  // New overflow bucket
  // ---------------------------------------------------------------------------
  // The bucket is written whole: NEXT zero, VERSION 1, the first slot's
  // occupancy bit and the key and value in that slot, every other byte zero.
  localparam int IMAGE_DEPTH = 4;
  localparam int IMAGE_W = MSHR_W + 1 + BEAT_W;

  logic [2*BEAT_W-1:0] image;
  logic                image_second_q;
  logic [ MSHR_W-1:0]  image_entry_q;
  logic [ BEAT_W-1:0]  image_high_q;
  logic                image_push;
  logic [IMAGE_W-1:0]  image_push_data;
  logic                image_pop_valid;
  logic                image_pop;
  logic [IMAGE_W-1:0]  image_pop_data;
  logic [$clog2(IMAGE_DEPTH+1)-1:0] image_count;
  // the room check keeps every push within the queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic                image_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    image = '0;
    image[8*BKT_VERSION_OFF+:8*BKT_VERSION_BYTES] = (8 * BKT_VERSION_BYTES)'(1);
    image[8*BKT_OCC_OFF] = 1'b1;
    if (image_req.key16) begin
      image[8*BKT_SLOT_OFF+:8*BKT_KEY16_BYTES] = image_req.data[HREQ_KEY_LSB+:8*BKT_KEY16_BYTES];
      image[8*(BKT_SLOT_OFF+BKT_KEY16_BYTES)+:8*BKT_VALUE_BYTES] =
          image_req.data[HREQ_VALUE_LSB+:8*BKT_VALUE_BYTES];
    end else begin
      image[8*BKT_SLOT_OFF+:8*BKT_KEY8_BYTES] = image_req.data[HREQ_KEY_LSB+:8*BKT_KEY8_BYTES];
      image[8*(BKT_SLOT_OFF+BKT_KEY8_BYTES)+:8*BKT_VALUE_BYTES] =
          image_req.data[HREQ_VALUE_LSB+:8*BKT_VALUE_BYTES];
    end
  end

  logic image_io_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      image_second_q <= 1'b0;
      image_io_q     <= 1'b0;
    end else begin
      image_second_q <= image_valid;
      image_io_q     <= image_valid && image_io;
    end
  end

  always_ff @(posedge clk) begin
    if (image_valid) begin
      image_entry_q <= image_entry;
      image_high_q  <= image[BEAT_W+:BEAT_W];
    end
  end

  assign image_push      = image_valid || image_second_q;
  assign image_push_data = image_second_q ?
      {image_entry_q, 1'b1, (image_io_q ? image_req.data : image_high_q)} :
      {image_entry, 1'b0, (image_io ? image_req.data : image[0+:BEAT_W])};
  assign image_room      = (32'(image_count) + 32'(image_second_q)) <= IMAGE_DEPTH - 2;

  iv_fifo #(
      .WIDTH(IMAGE_W),
      .DEPTH(IMAGE_DEPTH)
  ) u_image_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(image_push),
      .push_ready(image_push_ready),
      .push_data (image_push_data),
      .pop_valid (image_pop_valid),
      .pop_ready (image_pop),
      .pop_data  (image_pop_data),
      .count     (image_count)
  );

  // Memory read data is never back-pressured, so snoop data waits for it,
  // and new bucket images wait for both.
  assign snoop_ready    = !fill_valid;
  assign image_pop      = image_pop_valid && !fill_valid && !snoop_valid;
  assign image_we       = image_pop;
  assign image_we_entry = image_pop_data[IMAGE_W-1-:MSHR_W];
  assign fb_we          = fill_valid || snoop_valid || image_pop;

  always_comb begin
    if (fill_valid) begin
      fb_waddr = {fill.entry[ENTRY_BITS-1:0], fill.beat};
      fb_wdata = {fill.error, fill.data};
    end else if (snoop_valid) begin
      fb_waddr = {snoop_data.entry[ENTRY_BITS-1:0], snoop_data.beat};
      fb_wdata = {1'b0, snoop_data.data};
    end else begin
      fb_waddr = {image_we_entry[ENTRY_BITS-1:0], image_pop_data[BEAT_W]};
      fb_wdata = {1'b0, image_pop_data[BEAT_W-1:0]};
    end
  end

  // Each beat is read a stage before its array write, so that it can be
  // encoded and registered. Data operations are at least two cycles apart,
  // so the two reads never meet.
  assign fb_re    = b2_fill_read || b3_fill_read;
  assign fb_raddr = b2_fill_read ? {b2_fill_entry[ENTRY_BITS-1:0], 1'b0} :
      {b3_fill_entry[ENTRY_BITS-1:0], 1'b1};

  iv_ram_1r1w #(
      .WIDTH(FILL_W),
      .DEPTH(FILL_DEPTH)
  ) u_fill_buffer (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (fb_re),
      .raddr(fb_raddr),
      .rdata(fb_rdata),
      .we   (fb_we),
      .waddr(fb_waddr),
      .wdata(fb_wdata)
  );

  // ===========================================================================
  // Beat sequencing
  // ===========================================================================
  // Beat 0 goes to the array at B4 and beat 1 at B5. Read data returns a
  // cycle later and is decoded at once.
  data_op_t b5_data_op;
  rsp_op_t  b5_rsp_op;
  data_op_t b6_data_op;
  // the second beat takes only the header of its response
  /* verilator lint_off UNUSEDSIGNAL */
  rsp_op_t  b6_rsp_op;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b5_data_op <= '0;
      b5_rsp_op  <= '0;
      b6_data_op <= '0;
      b6_rsp_op  <= '0;
    end else begin
      b5_data_op <= b4_data_op;
      b5_rsp_op  <= b4_rsp_op;
      b6_data_op <= b5_data_op;
      b6_rsp_op  <= b5_rsp_op;
    end
  end

  // The array serves beat 0 of the operation in B4, beat 1 of the one in B5,
  // or the late rewrite of a bucket or an atomic beat, one at a time. The
  // second beat is chosen by local copies of its valid bit, one per group of
  // address and control pins, so that no single register drives every pin of
  // the array. The copies are kept apart in synthesis, which would otherwise
  // join equal registers. A one-beat access (an atomic) has no second beat.
  localparam int ACCESS_BEAT = 0;
  localparam int ACCESS_WRITE = 1;
  localparam int ACCESS_WAY = 2;
  localparam int ACCESS_SET = 3;
  localparam int ACCESS_COPIES = 4;

  (* dont_touch = "true" *)
  logic [ACCESS_COPIES-1:0] access_b5;
  logic                     access_beat;
  logic                     access_write;
  logic [     SET_BITS-1:0] access_set;
  logic [     WAY_BITS-1:0] access_way;
  logic                     second_access;

  always_ff @(posedge clk) begin
    if (!rst_n) access_b5 <= '0;
    else access_b5 <= {ACCESS_COPIES{b4_data_op.valid && !b4_data_op.single}};
  end

  assign second_access = b5_data_op.valid && !b5_data_op.single;

  assign access_beat  = access_b5[ACCESS_BEAT] ||
      (late_we ? late_beat : (b4_data_op.single && b4_data_op.beat));
  assign access_write = access_b5[ACCESS_WRITE] ? b5_data_op.write :
      (late_we || b4_data_op.write);
  assign access_way   = access_b5[ACCESS_WAY] ? b5_data_op.way[WAY_BITS-1:0] :
      (late_we ? late_way[WAY_BITS-1:0] : b4_data_op.way[WAY_BITS-1:0]);
  assign access_set   = access_b5[ACCESS_SET] ? b5_data_op.set[SET_BITS-1:0] :
      (late_we ? late_set[SET_BITS-1:0] : b4_data_op.set[SET_BITS-1:0]);

  // ===========================================================================
  // Data array write path
  // ===========================================================================
  // The beat written in the next cycle is encoded now: beat 0 of a drain in
  // B3, beat 1 of a drain in B4, or the request data of the flit in B3.
  logic [ BEAT_W-1:0] write_beat;
  logic [DCODE_W-1:0] next_code;
  logic [DCODE_W-1:0] write_code;
  logic               fill_next;
  logic               write_poison;

  assign fill_next    = b3_fill_read || (b4_data_op.valid && b4_data_op.from_fill);
  assign write_beat   = fill_next ? fb_rdata[BEAT_W-1:0] : b3_write_data;
  assign write_poison = fill_next &&
      (fb_rdata[BEAT_W] || (b3_fill_read ? b3_fill_poison : b4_data_op.poison));

  iv_secded_beat_enc #(
      .WORDS (WORDS_PER_BEAT),
      .WORD_W(WORD_W)
  ) u_beat_enc (
      .data  (write_beat),
      .poison({WORDS_PER_BEAT{write_poison}}),
      .code  (next_code)
  );

  always_ff @(posedge clk) begin
    write_code <= next_code;
  end

  // ===========================================================================
  // Data array
  // ===========================================================================
  logic                   data_en;
  logic                   array_en;
  logic [DATA_ADDR_W-1:0] data_addr;
  logic [    DCODE_W-1:0] data_rdata;

  assign data_en = b4_data_op.valid || b5_data_op.valid;
  assign array_en = (data_en && (b4_data_op.valid || second_access)) || late_we;
  // The set is scaled by the line count of a set, so a way count that is not a
  // power of two leaves no hole in the array. For 8 or 16 ways it is a shift.
  assign data_addr = DATA_ADDR_W'(access_set) * DATA_ADDR_W'(NUM_WAYS * BEATS_PER_LINE)
                   + DATA_ADDR_W'({access_way, access_beat});

  iv_ram_1p #(
      .WIDTH(DCODE_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (array_en),
      .we   (access_write),
      .addr (data_addr),
      .wdata((late_we ? late_code : write_code) ^ inject_flip),
      .rdata(data_rdata)
  );

  assign array_write = array_en && access_write;

  // ===========================================================================
  // Read return and decode
  // ===========================================================================
  // a read return decodes a few fields of its op
  /* verilator lint_off UNUSEDSIGNAL */
  data_op_t                      return_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          return_beat;
  logic                          return_index;
  logic                          return_read;
  logic     [        BEAT_W-1:0] read_beat;
  logic     [WORDS_PER_BEAT-1:0] read_single;
  logic     [WORDS_PER_BEAT-1:0] read_double;

  assign return_beat = !b5_data_op.valid;
  assign return_index = return_beat || (b5_data_op.single && b5_data_op.beat);
  assign return_op = b5_data_op.valid ? b5_data_op : b6_data_op;
  assign return_read = (b5_data_op.valid || (b6_data_op.valid && !b6_data_op.single)) &&
      !return_op.write && (return_op.dest != DEST_NONE);

  for (genvar i = 0; i < WORDS_PER_BEAT; i++) begin : g_dec
    iv_secded_dec #(
        .DATA_W(WORD_W)
    ) u_dec (
        .data_in     (data_rdata[i*WORD_CODE_W+:WORD_W]),
        .check_in    (data_rdata[i*WORD_CODE_W+WORD_W+:WORD_CHECK_W]),
        .data_out    (read_beat[i*WORD_W+:WORD_W]),
        .single_error(read_single[i]),
        .double_error(read_double[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  // A response without data leaves at B5 with its first beat slot.
  logic first_rsp;
  logic second_rsp;

  assign first_rsp  = b5_rsp_op.valid;
  assign second_rsp = !b5_rsp_op.valid && b6_rsp_op.valid && b6_rsp_op.two_beats;

  always_comb begin
    rsp_push = first_rsp || second_rsp;
    rsp_beat = first_rsp ? b5_rsp_op.beat : b6_rsp_op.beat;
    rsp_beat.beat = second_rsp;
    rsp_beat.last = second_rsp || !b5_rsp_op.two_beats;
    rsp_beat.data = '0;
    rsp_beat.poison = '0;
    if (return_read && return_op.dest == DEST_RSP) begin
      rsp_beat.data   = read_beat;
      rsp_beat.poison = read_double;
    end
  end

  // ---------------------------------------------------------------------------
  // Bucket passes and atomics
  // ---------------------------------------------------------------------------
  assign rmw_valid  = return_read && (return_op.dest == DEST_RMW);
  assign rmw_beat   = return_index;
  assign rmw_data   = read_beat;
  assign rmw_double = read_double;

  // ---------------------------------------------------------------------------
  // Victim move
  // ---------------------------------------------------------------------------
  assign wb_we     = return_read && (return_op.dest == DEST_WB);
  assign wb_index  = return_op.wb;
  assign wb_beat   = return_beat;
  assign wb_data   = read_beat;
  assign wb_poison = |read_double;

  // ---------------------------------------------------------------------------
  // Error event
  // ---------------------------------------------------------------------------
  // An atomic reads one word, so errors in the other words of its beat are
  // not its own and are left for the next full read. A bucket pass is one
  // read of the bucket, so its two beats give one event, at the line address.
  logic [WORDS_PER_BEAT-1:0] err_words;
  logic                      bucket_read;
  logic [WORDS_PER_BEAT-1:0] first_single_q;
  logic [WORDS_PER_BEAT-1:0] first_double_q;
  logic [WORDS_PER_BEAT-1:0] any_single;
  logic [WORDS_PER_BEAT-1:0] any_double;

  assign err_words = return_op.single ? (WORDS_PER_BEAT'(1) << return_op.word) : '1;
  assign bucket_read = return_read && (return_op.dest == DEST_RMW) && !return_op.single;

  always_ff @(posedge clk) begin
    if (bucket_read && !return_index) begin
      first_single_q <= read_single;
      first_double_q <= read_double;
    end
  end

  assign any_single = (bucket_read && return_index) ? (read_single | first_single_q) : read_single;
  assign any_double = (bucket_read && return_index) ? (read_double | first_double_q) : read_double;

  always_comb begin
    err_valid      = return_read && !(bucket_read && !return_index) &&
        (((any_single | any_double) & err_words) != '0);
    err_event      = '0;
    err_event.unit = ERR_UNIT_BANK + ERR_UNIT_W'(BANK_INDEX);
    err_event.code = ((any_double & err_words) != '0) ? ERR_DATA_UNCORR : ERR_DATA_CORRECTED;
    err_event.addr = {return_op.line, LINE_OFF_W'(0)} + (bucket_read ? '0 :
        (ADDR_W'({return_index, BEAT_OFF_W'(0)}) +
        (return_op.single ? ADDR_W'({return_op.word, WORD_OFF_W'(0)}) : '0)));
    err_event.info = ERR_INFO_W'({any_double, any_single});
  end

  // A scrub reads with no destination, so it neither logs nor queues itself.
  assign corrected_valid = err_valid && ((any_single & err_words) != '0);
  assign corrected_line  = return_op.line;
  assign corrected_way   = return_op.way;
  assign read_data       = read_beat;
  assign read_uncorr     = read_double;

endmodule
