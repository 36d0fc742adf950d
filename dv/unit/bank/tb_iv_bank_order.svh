// -----------------------------------------------------------------------------
// tb_iv_bank_order.svh : overflow lines taken in acceptance order
// -----------------------------------------------------------------------------

  // ===========================================================================
  // Allocation turns
  // ===========================================================================
  // Port 0 sends an insert into chain 39, whose two buckets are full, and then
  // an upsert into chain 35, whose single bucket is full. The upsert decides
  // its new bucket a pass before the insert, but the insert is older and must
  // take the first line of the region. The model hands lines out in the order
  // the requests are queued.
  int cov_turn_waits;

  always @(posedge clk) begin
    if (rst_n && dut.u_hash.dec_wait) cov_turn_waits++;
  end

  task automatic alloc_order_tests();
    int waits_before;
    hash_update(2, OP_INSERT, 39, 128'hC005, 0, 3, 64'h5, ALLOC_TABLE);
    wait_all();

    @(posedge clk);
    ovf_reset[ALLOC_TABLE] <= 1'b1;
    @(posedge clk);
    ovf_reset[ALLOC_TABLE] <= 1'b0;
    repeat (8) @(posedge clk);
    model_next_alloc = ALLOC_FIRST;

    waits_before = cov_turn_waits;
    hash_update(0, OP_INSERT, 39, 128'hC006, 0, 3, 64'h6, ALLOC_TABLE);
    hash_update(0, OP_UPSERT_ADD, 35, 128'hC007, 0, 2, 64'h7, ALLOC_TABLE);
    wait_all();
    check(model_next_alloc == ALLOC_FIRST + 2, "racing updates did not take two new buckets");
    check(cov_turn_waits != waits_before,
          "the younger update did not reach its allocation before the older one");

    // both new buckets and both linked tails read back against the model
    send(1, ALLOC_FIRST, OP_READ_SHARED);
    send(1, ALLOC_FIRST + 1, OP_READ_SHARED);
    send(1, 47, OP_READ_SHARED);
    send(1, 35, OP_READ_SHARED);
    wait_all();
    probe(3, 39, 128'hC006, 0, 3);
    probe(3, 35, 128'hC007, 0, 2);
    wait_all();
    $display("tb_iv_bank: %0d allocation turns waited for an older update",
             cov_turn_waits - waits_before);
  endtask
