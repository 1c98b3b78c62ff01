package spw_tb_pkg;
  `include "spw_params.vh"

  import "DPI-C" function void spw_model_init(input int seed);
  import "DPI-C" function void spw_model_map(
    input int ways,
    input longint spad_base
  );
  import "DPI-C" function void spw_model_tile_reset(input longint op);
  import "DPI-C" function void spw_model_l2_loss(input longint op);
  import "DPI-C" function void spw_model_spad_store(
    input int offset,
    input int data,
    input int strb
  );
  import "DPI-C" function int spw_model_spad_check(
    input int offset,
    input int data
  );
  import "DPI-C" function int spw_model_spad_word(input int offset);
  import "DPI-C" function int spw_model_spad_defined(input int offset);
  import "DPI-C" function void spw_model_store(
    input longint op,
    input longint addr,
    input int data,
    input int strb
  );
  import "DPI-C" function void spw_model_load_begin(input longint op);
  import "DPI-C" function int spw_model_load_check(
    input longint op,
    input longint addr,
    input int data
  );
  import "DPI-C" function void spw_model_load_end(input longint op);
  import "DPI-C" function void spw_model_acquire(input longint op);
  import "DPI-C" function void spw_model_acquire_late(input longint op);
  import "DPI-C" function int spw_model_write_check(
    input longint handle,
    input longint block,
    input bit [63:0] mask,
    input bit [511:0] data
  );
  import "DPI-C" function void spw_model_write_perform(input longint handle);
  import "DPI-C" function void spw_model_write_drop(input longint handle);
  import "DPI-C" function void spw_model_ack();
  import "DPI-C" function void spw_model_vt_write(
    input int tile,
    input longint addr,
    input int data,
    input int strb
  );
  import "DPI-C" function void spw_model_l2_block(
    input longint block,
    output bit [511:0] data
  );
  import "DPI-C" function int spw_model_l2_byte(input longint addr);
  import "DPI-C" function int spw_model_release_check(input longint op);
  import "DPI-C" function longint spw_model_writes_performed();
  import "DPI-C" function string spw_model_message();
  import "DPI-C" function int spw_model_amo(
    input int op,
    input int old_word,
    input int operand_word,
    input int cmp_word
  );
  import "DPI-C" function int spw_model_l2_atomic(
    input longint addr,
    input int op,
    input int operand,
    input int cmp
  );
  import "DPI-C" function void spw_model_spad_forget(input int offset);

  localparam int NUM_IDS = 1 << SPW_ID_W;

  // lane regions
  localparam int REGION_SPAD = 0;
  localparam int REGION_CACHE = 1;
  localparam int REGION_MISALIGNED = 2;
  localparam int REGION_RANGE = 3;
  localparam int REGION_NO_WAYS = 4;

  // register offsets
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CARVE = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_SPAD_BASE = 12'h00C;
  localparam bit [11:0] REG_ERR_STATUS = 12'h010;
  localparam bit [11:0] REG_ERR_ADDR_LO = 12'h014;
  localparam bit [11:0] REG_ERR_ADDR_HI = 12'h018;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h01C;

  function automatic void fail(string what);
    $display("FAIL %s", what);
    $fatal(1, "%s", what);
  endfunction

  `include "spw_req.sv"
  `include "spw_scoreboard.sv"
  `include "spw_access_driver.sv"
  `include "spw_rsp_monitor.sv"
  `include "spw_l2_model.sv"
  `include "spw_apb_driver.sv"
  `include "spw_env.sv"
  `include "spw_tests.sv"
endpackage
