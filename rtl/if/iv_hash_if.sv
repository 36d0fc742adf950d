// -----------------------------------------------------------------------------
// iv_hash_if.sv : bank pipeline to hash engine channels
// -----------------------------------------------------------------------------

interface iv_hash_if;
  import iv_pkg::*;
  import iv_hash_pkg::*;

  // corrected bucket read at B6, one per pass
  logic                  pass_valid;
  iv_hash_pass_t         pass;

  // decision, a fixed number of cycles after its pass, never stalled
  logic                  dec_valid;
  iv_hash_dec_t          dec;

  // a new overflow bucket will be needed by the decision of the next cycle
  logic                  early_new;
  logic [HASH_TAG_W-1:0] early_tag;

  // corrupt NEXT pointer met, with the decision
  logic                  err_valid;
  iv_err_event_t         err;

  modport bank(
      output pass_valid,
      output pass,
      input dec_valid,
      input dec,
      input err_valid,
      input err,
      input early_new,
      input early_tag
  );

  modport hash(
      input pass_valid,
      input pass,
      output dec_valid,
      output dec,
      output err_valid,
      output err,
      output early_new,
      output early_tag
  );

endinterface
