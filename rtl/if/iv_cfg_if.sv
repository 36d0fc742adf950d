// -----------------------------------------------------------------------------
// iv_cfg_if.sv : register values distributed to the units
// -----------------------------------------------------------------------------

interface iv_cfg_if;
  import iv_pkg::*;

  iv_desc_t [NUM_TABLES-1:0]                      desc;
  logic     [NUM_CLASSES-1:0][     MAX_WAYS-1:0]  part_mask;
  logic     [NUM_REQUESTERS-1:0][   CLASS_W-1:0]  req_class;
  logic     [MAX_PORTS-1:0][     PIN_COUNT_W-1:0] quota;
  logic                                           pf_enable;
  logic     [PF_DISTANCE_W-1:0]                   pf_distance;

  // a write of a table's overflow base or size, one cycle
  logic     [NUM_TABLES-1:0]                      ovf_reset;

  modport csr(
      output desc,
      output part_mask,
      output req_class,
      output quota,
      output pf_enable,
      output pf_distance,
      output ovf_reset
  );

  modport user(
      input desc,
      input part_mask,
      input req_class,
      input quota,
      input pf_enable,
      input pf_distance,
      input ovf_reset
  );

endinterface
