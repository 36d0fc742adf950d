// -----------------------------------------------------------------------------
// tb_dir_ref_pkg.sv : reference coherence table for the directory bench
// -----------------------------------------------------------------------------

package tb_dir_ref_pkg;
  import iv_pkg::*;

  // ---------------------------------------------------------------------------
  // Expected decision for one request
  // ---------------------------------------------------------------------------
  // Written per port from the coherence table: each L1 is either absent, a
  // shared holder or the single owner (E or M) when the unique flag is set.
  function automatic iv_dir_out_t decide(iv_dir_in_t in);
    iv_dir_out_t                 o;
    int                          req;
    int                          owner;
    bit                          req_holds;
    logic        [MAX_PORTS-1:0] rest;
    logic        [MAX_PORTS-1:0] all_holders;

    o            = '0;
    o.grant      = MESI_I;
    o.snoop_kind = SNP_INVALIDATE;
    o.next_state = in.state;

    req          = (in.src < MAX_PORTS) ? int'(in.src) : -1;
    owner        = -1;
    rest         = '0;
    for (int p = 0; p < MAX_PORTS; p++) begin
      if (in.state.sharers[p]) begin
        if (in.state.exclusive) owner = p;
        if (p != req) rest[p] = 1'b1;
      end
    end
    all_holders = in.state.sharers;
    req_holds   = (req >= 0) && in.state.sharers[req];

    if (!in.hit) return o;

    case (in.opcode)
      OP_READ_SHARED: begin
        if (owner >= 0 && owner != req) begin
          o.snoop          = 1;
          o.snoop_kind     = SNP_DOWNGRADE;
          o.targets[owner] = 1'b1;
        end else begin
          o.respond     = 1;
          o.with_data   = 1;
          o.state_write = 1;
          if (rest == 0 && !in.state.pinned) begin
            o.grant                   = MESI_E;
            o.next_state.sharers      = '0;
            o.next_state.sharers[req] = 1'b1;
            o.next_state.exclusive    = 1;
          end else begin
            o.grant                   = MESI_S;
            o.next_state.sharers[req] = 1'b1;
            o.next_state.exclusive    = 0;
          end
        end
      end

      OP_READ_UNIQUE, OP_UPGRADE: begin
        if (rest != 0) begin
          o.snoop   = 1;
          o.targets = rest;
        end else begin
          o.respond                 = 1;
          o.grant                   = MESI_E;
          o.with_data               = !(in.opcode == OP_UPGRADE && req_holds);
          o.state_write             = 1;
          o.next_state.sharers      = '0;
          o.next_state.sharers[req] = 1'b1;
          o.next_state.exclusive    = 1;
        end
      end

      OP_WRITE_BACK, OP_EVICT: begin
        o.respond     = 1;
        o.state_write = 1;
        if (req >= 0) o.next_state.sharers[req] = 1'b0;
        if (owner >= 0 && owner == req) begin
          o.next_state.exclusive = 0;
          if (in.opcode == OP_WRITE_BACK) begin
            o.take_data        = 1;
            o.next_state.dirty = 1;
          end
        end
      end

      OP_IO_READ, OP_PROBE, OP_CLEAN: begin
        if (owner >= 0) begin
          o.snoop          = 1;
          o.snoop_kind     = SNP_DOWNGRADE;
          o.targets[owner] = 1'b1;
        end else begin
          o.respond   = 1;
          o.with_data = (in.opcode == OP_IO_READ);
        end
      end

      OP_IO_WRITE: begin
        if (all_holders != 0) begin
          o.snoop   = 1;
          o.targets = all_holders;
        end else begin
          o.respond          = 1;
          o.take_data        = 1;
          o.state_write      = 1;
          o.next_state.dirty = 1;
        end
      end

      OP_INSERT, OP_UPSERT_ADD, OP_DELETE, OP_ATOMIC, OP_INVALIDATE, OP_CLEAN_INV: begin
        if (all_holders != 0) begin
          o.snoop   = 1;
          o.targets = all_holders;
        end else begin
          o.respond = 1;
        end
      end

      default: o.respond = 1;
    endcase
    return o;
  endfunction

  // ---------------------------------------------------------------------------
  // Expected line state after a snoop job
  // ---------------------------------------------------------------------------
  function automatic iv_line_state_t apply(iv_line_state_t state, iv_snoop_job_t job,
                                           iv_snoop_done_t done);
    iv_line_state_t n;
    n = state;
    for (int p = 0; p < MAX_PORTS; p++) begin
      if (job.targets[p]) n.sharers[p] = (job.kind == SNP_DOWNGRADE) && done.still_held[p];
    end
    n.exclusive = 0;
    if (done.dirty) n.dirty = 1;
    return n;
  endfunction

endpackage
