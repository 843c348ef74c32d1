// ============================================================================
// macl_model_pkg.sv
// DPI imports of the Motala-ACL reference model
// ============================================================================

package macl_model_pkg;

  // --------------------------------------------------------------------------
  // Lifecycle
  // --------------------------------------------------------------------------
  import "DPI-C" function chandle macl_model_create(input int rules_per_module);
  import "DPI-C" function chandle macl_model_copy(input chandle model);
  import "DPI-C" function void macl_model_free(input chandle model);
  import "DPI-C" function void macl_model_reset(input chandle model);
  import "DPI-C" function int macl_model_rules_per_module(input chandle model);

  // --------------------------------------------------------------------------
  // Registers and commands
  // --------------------------------------------------------------------------
  import "DPI-C" function void macl_model_set_staging(
    input chandle      model,
    input int          word,
    input int unsigned value
  );
  import "DPI-C" function int unsigned macl_model_get_staging(
    input chandle model,
    input int     word
  );
  import "DPI-C" function void macl_model_set_shadow(
    input chandle      model,
    input int          dir,
    input int          number,
    input int unsigned bounds
  );
  import "DPI-C" function void macl_model_set_default_action(
    input chandle      model,
    input int unsigned action
  );
  import "DPI-C" function int macl_model_doorbell_check(
    input chandle      model,
    input int unsigned doorbell
  );
  import "DPI-C" function int macl_model_doorbell(
    input chandle      model,
    input int unsigned doorbell
  );
  import "DPI-C" function int macl_model_write_rule(
    input chandle         model,
    input int             index,
    input bit     [671:0] staging
  );

  // --------------------------------------------------------------------------
  // Queries
  // --------------------------------------------------------------------------
  import "DPI-C" function int macl_model_lookup(
    input  chandle              model,
    input  bit          [319:0] key,
    input  int                  key_type,
    output int                  index,
    output int unsigned         action
  );
  import "DPI-C" function int macl_model_rule_matches(
    input chandle         model,
    input int             index,
    input bit     [319:0] key,
    input int             key_type
  );
  import "DPI-C" function int macl_model_readback(
    input  chandle         model,
    input  int             index,
    output bit     [671:0] fields
  );
  import "DPI-C" function int macl_model_bank_mode(
    input chandle model,
    input int     bank
  );
  import "DPI-C" function int unsigned macl_model_shadow_bounds(
    input chandle model,
    input int     dir,
    input int     number
  );
  import "DPI-C" function int unsigned macl_model_active_bounds(
    input chandle model,
    input int     dir,
    input int     number
  );
  import "DPI-C" function int unsigned macl_model_default_action(input chandle model);
  import "DPI-C" function int macl_model_checker_hits(
    input chandle model,
    input int     dir,
    input int     port
  );

  // --------------------------------------------------------------------------
  // Constants shared with the C side
  // --------------------------------------------------------------------------
  localparam int STAGING_WORDS = 21;
  localparam int STG_SRC_VALUE = 0;
  localparam int STG_SRC_MASK = 4;
  localparam int STG_DST_VALUE = 8;
  localparam int STG_DST_MASK = 12;
  localparam int STG_PORT_VALUE = 16;
  localparam int STG_PORT_MASK = 17;
  localparam int STG_PROTO = 18;
  localparam int STG_CHECKER_SEL = 19;
  localparam int STG_ACTION = 20;

  localparam int RB_FLAG_VALID = 1;
  localparam int RB_FLAG_FIELDS = 2;
  localparam int RB_FLAG_ACTION = 4;

endpackage
