// -----------------------------------------------------------------------------
// iv_dir_decide.sv : coherence decision for one request
// -----------------------------------------------------------------------------

module iv_dir_decide
  import iv_pkg::*;
(
    input  iv_dir_in_t  in,
    output iv_dir_out_t out
);

  logic [MAX_PORTS-1:0] requester;
  logic [MAX_PORTS-1:0] others;
  logic                 from_engine;
  logic                 is_sharer;
  logic                 any_other;
  logic                 owner_elsewhere;
  logic                 owner_present;
  logic                 any_copy;
  logic                 is_owner;

  // ---------------------------------------------------------------------------
  // Requester and holders
  // ---------------------------------------------------------------------------
  assign from_engine     = (in.src < SRC_W'(MAX_PORTS));
  assign requester       = from_engine ? (MAX_PORTS'(1) << in.src[PORT_W-1:0]) : '0;
  assign others          = in.state.sharers & ~requester;
  assign is_sharer       = |(in.state.sharers & requester);
  assign any_other       = |others;
  assign any_copy        = |in.state.sharers;
  assign owner_elsewhere = in.state.exclusive && any_other;
  assign owner_present   = in.state.exclusive && any_copy;
  assign is_owner        = in.state.exclusive && is_sharer && !any_other;

  // ---------------------------------------------------------------------------
  // Decision table
  // ---------------------------------------------------------------------------
  // Outcome per case, on a hit. "others" are the sharers other than the
  // requester, "owner" means exclusive is set with a sharer other than the
  // requester. A miss returns nothing: the bank fills and runs the request again.
  //
  //   Request                          Snoop              Response        Next state
  //   ReadShared, owner elsewhere      Downgrade owner    none            unchanged
  //   ReadShared, no others, unpinned  none               E + line        {req}, excl
  //   ReadShared, otherwise            none               S + line        +req, not excl
  //   ReadUnique, others               Invalidate others  none            unchanged
  //   ReadUnique, no others            none               E + line        {req}, excl
  //   Upgrade, requester a sharer      as ReadUnique      E, no line      {req}, excl
  //   Upgrade, requester not sharer    as ReadUnique      E + line        {req}, excl
  //   WriteBack from the owner         none               ack, take data  -req, dirty
  //   WriteBack from anyone else       none               ack, drop data  -req
  //   Evict                            none               ack             -req
  //   Host read, owner present         Downgrade owner    none            unchanged
  //   Host read, no owner              none               I + line        unchanged
  //   Host write, any L1 copy          Invalidate all     none            unchanged
  //   Host write, no L1 copy           none               ack, take data  dirty
  //   Probe, Clean, owner present      Downgrade owner    none            unchanged
  //   Hash update, atomic,
  //   Invalidate, CleanInv, copies     Invalidate all     none            unchanged
  //   Any other request                none               proceed         unchanged
  //
  // "proceed" (respond with grant I, no line, no state write) hands the request
  // to the unit that owns the operation, which writes its own state changes.

  always_comb begin
    out            = '0;
    out.snoop_kind = SNP_INVALIDATE;
    out.grant      = MESI_I;
    out.next_state = in.state;

    if (in.hit) begin
      unique case (in.opcode)
        OP_READ_SHARED: begin
          if (owner_elsewhere) begin
            out.snoop      = 1'b1;
            out.snoop_kind = SNP_DOWNGRADE;
            out.targets    = others;
          end else begin
            out.respond     = 1'b1;
            out.with_data   = 1'b1;
            out.state_write = 1'b1;
            if (!any_other && !in.state.pinned) begin
              out.grant                = MESI_E;
              out.next_state.sharers   = requester;
              out.next_state.exclusive = 1'b1;
            end else begin
              out.grant                = MESI_S;
              out.next_state.sharers   = in.state.sharers | requester;
              out.next_state.exclusive = 1'b0;
            end
          end
        end

        OP_READ_UNIQUE, OP_UPGRADE: begin
          if (any_other) begin
            out.snoop      = 1'b1;
            out.snoop_kind = SNP_INVALIDATE;
            out.targets    = others;
          end else begin
            out.respond              = 1'b1;
            out.grant                = MESI_E;
            out.with_data            = (in.opcode == OP_READ_UNIQUE) || !is_sharer;
            out.state_write          = 1'b1;
            out.next_state.sharers   = requester;
            out.next_state.exclusive = 1'b1;
          end
        end

        OP_WRITE_BACK, OP_EVICT: begin
          out.respond            = 1'b1;
          out.state_write        = 1'b1;
          out.next_state.sharers = in.state.sharers & ~requester;
          if (is_owner) begin
            out.next_state.exclusive = 1'b0;
            if (in.opcode == OP_WRITE_BACK) begin
              out.take_data        = 1'b1;
              out.next_state.dirty = 1'b1;
            end
          end
        end

        OP_IO_READ, OP_PROBE, OP_CLEAN: begin
          if (owner_present) begin
            out.snoop      = 1'b1;
            out.snoop_kind = SNP_DOWNGRADE;
            out.targets    = in.state.sharers;
          end else begin
            out.respond   = 1'b1;
            out.with_data = (in.opcode == OP_IO_READ);
          end
        end

        OP_IO_WRITE: begin
          if (any_copy) begin
            out.snoop      = 1'b1;
            out.snoop_kind = SNP_INVALIDATE;
            out.targets    = in.state.sharers;
          end else begin
            out.respond          = 1'b1;
            out.take_data        = 1'b1;
            out.state_write      = 1'b1;
            out.next_state.dirty = 1'b1;
          end
        end

        OP_INSERT, OP_UPSERT_ADD, OP_DELETE, OP_ATOMIC, OP_INVALIDATE, OP_CLEAN_INV: begin
          if (any_copy) begin
            out.snoop      = 1'b1;
            out.snoop_kind = SNP_INVALIDATE;
            out.targets    = in.state.sharers;
          end else begin
            out.respond = 1'b1;
          end
        end

        default: begin
          out.respond = 1'b1;
        end
      endcase
    end
  end

endmodule
