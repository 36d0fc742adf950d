// -----------------------------------------------------------------------------
// iv_dir_decide_chk.sv : coherence decision invariants
// -----------------------------------------------------------------------------

module iv_dir_decide_chk
  import iv_pkg::*;
(
    input iv_dir_in_t  in,
    input iv_dir_out_t out,
    input logic        discard
);

  logic [MAX_PORTS-1:0] requester;
  logic [MAX_PORTS-1:0] others;
  logic                 known;

  assign requester = (in.src < SRC_W'(MAX_PORTS)) ? (MAX_PORTS'(1) << in.src[PORT_W-1:0]) : '0;
  assign others    = in.state.sharers & ~requester;
  assign known     = !$isunknown({in, out});

  // The decision has no clock of its own, so these are final deferred
  // assertions, which see the settled values of each time step.
  always_comb begin
    if (known) begin
      a_unique_grant :
      assert final (!(out.respond && out.grant inside {MESI_E, MESI_M}) || others == '0)
      else $error("E or M granted while another port holds the line");

      a_pinned_shared :
      assert final (!(out.respond && out.grant == MESI_E && in.opcode == OP_READ_SHARED) ||
                    !in.state.pinned)
      else $error("ReadShared of a pinned line granted E");

      a_snoop_or_respond :
      assert final (!(out.snoop && out.respond))
      else $error("snoop and response in one decision");

      a_snoop_targets :
      assert final (!out.snoop || (out.targets != '0 && (out.targets & ~in.state.sharers) == '0))
      else $error("snoop targets outside the holders");

      // Hash updates, atomics and probes recall the requester's own copy too.
      a_snoop_spares_reader :
      assert final (!(out.snoop && in.opcode inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE}) ||
                    (out.targets & requester) == '0)
      else $error("snoop to the requester of a coherent read");

      a_miss_idle :
      assert final (in.hit || !(out.snoop || out.respond || out.state_write))
      else $error("decision on a miss");

      // A state entry with an uncorrectable error decodes to any sharer set.
      // The bank drops that decision and recalls the line, so it is not judged.
      a_exclusive_single :
      assert final (discard || !(out.state_write && out.next_state.exclusive) || $onehot(
          out.next_state.sharers
      ))
      else $error("exclusive line with other than one sharer");
    end
  end

endmodule
