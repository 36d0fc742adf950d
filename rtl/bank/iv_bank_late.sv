// -----------------------------------------------------------------------------
// iv_bank_late.sv : late data rewrites and read-modify-write ends
// -----------------------------------------------------------------------------

module iv_bank_late
  import iv_pkg::*;
  import iv_bank_pkg::*;
(
    // atomics
    input logic               atomic_late_we,
    input logic [  SET_W-1:0] atomic_late_set,
    input logic [  WAY_W-1:0] atomic_late_way,
    input logic               atomic_late_beat,
    input logic [DCODE_W-1:0] atomic_late_code,
    input logic               atomic_done,
    input logic [ MSHR_W-1:0] atomic_done_entry,

    // hash engine
    input logic               hash_late_we,
    input logic [  SET_W-1:0] hash_late_set,
    input logic [  WAY_W-1:0] hash_late_way,
    input logic               hash_late_beat,
    input logic [DCODE_W-1:0] hash_late_code,

    // host write merge
    input logic               io_late_we,
    input logic [  SET_W-1:0] io_late_set,
    input logic [  WAY_W-1:0] io_late_way,
    input logic               io_late_beat,
    input logic [DCODE_W-1:0] io_late_code,
    input logic               io_done,
    input logic [ MSHR_W-1:0] io_done_entry,

    // scrub queue
    input logic               scrub_late_we,
    input logic [  SET_W-1:0] scrub_late_set,
    input logic [  WAY_W-1:0] scrub_late_way,
    input logic               scrub_late_beat,
    input logic [DCODE_W-1:0] scrub_late_code,

    // data array late write
    output logic               late_we,
    output logic [  SET_W-1:0] late_set,
    output logic [  WAY_W-1:0] late_way,
    output logic               late_beat,
    output logic [DCODE_W-1:0] late_code,

    // atomic or merge done
    output logic              rmw_done,
    output logic [MSHR_W-1:0] rmw_entry
);

  // ===========================================================================
  // Late rewrites
  // ===========================================================================
  // Late rewrites use slots reserved at issue, so no two of them meet.
  always_comb begin
    late_we   = atomic_late_we || hash_late_we || io_late_we || scrub_late_we;
    late_set  = atomic_late_set;
    late_way  = atomic_late_way;
    late_beat = atomic_late_beat;
    late_code = atomic_late_code;
    if (hash_late_we) begin
      late_set  = hash_late_set;
      late_way  = hash_late_way;
      late_beat = hash_late_beat;
      late_code = hash_late_code;
    end
    if (io_late_we) begin
      late_set  = io_late_set;
      late_way  = io_late_way;
      late_beat = io_late_beat;
      late_code = io_late_code;
    end
    if (scrub_late_we) begin
      late_set  = scrub_late_set;
      late_way  = scrub_late_way;
      late_beat = scrub_late_beat;
      late_code = scrub_late_code;
    end
  end

  // ===========================================================================
  // Read-modify-write ends
  // ===========================================================================
  // An atomic ends in its write slot and a merge in its second one, so the
  // two never end in the same cycle.
  assign rmw_done  = atomic_done || io_done;
  assign rmw_entry = io_done ? io_done_entry : atomic_done_entry;

endmodule
