// Device-memory side of the testbench: DPI imports of the host's device-memory model

package au_tb_dm_pkg;

  // Window, address map and bias
  import "DPI-C" function void au_dm_config(
    input longint unsigned base_line,
    input longint unsigned lines,
    input int interleave_shift,
    input int granule_shift
  );
  import "DPI-C" function int au_dm_in_window(input longint host_line);
  import "DPI-C" function longint au_dm_map(input longint host_line);
  import "DPI-C" function longint au_dm_granule(input longint host_line);
  import "DPI-C" function void au_dm_bias_set(
    input longint granule,
    input int state
  );
  import "DPI-C" function int au_dm_bias_get(input longint granule);
  import "DPI-C" function int au_dm_cancel_seen(input longint granule);
  import "DPI-C" function int au_dm_cancel_other(input longint granule);
  import "DPI-C" function int au_dm_recalls_open(input longint granule);

  // Image and memory slaves
  import "DPI-C" function void au_dm_image_line(
    input longint host_line,
    output bit [511:0] data
  );
  import "DPI-C" function void au_dm_image_write(
    input longint host_line,
    input bit [511:0] data
  );
  import "DPI-C" function void au_dm_image_set_poison(input longint host_line);
  import "DPI-C" function int au_dm_image_poisoned(input longint host_line);
  import "DPI-C" function int au_dm_mem_request(
    input int master,
    input int write,
    input longint addr,
    input int len,
    input int size,
    input int burst,
    input int user,
    input int bus_bytes,
    input longint cycle,
    output int resp
  );
  import "DPI-C" function void au_dm_mem_release(
    input int ticket,
    input longint cycle
  );
  import "DPI-C" function void au_dm_mem_read(
    input longint mem_line,
    output bit [511:0] data,
    output int poison
  );
  import "DPI-C" function void au_dm_mem_write(
    input int master,
    input longint mem_line,
    input bit [511:0] data,
    input longint mask,
    input int poison
  );
  import "DPI-C" function void au_dm_mem_write_failed(input longint mem_line);
  import "DPI-C" function void au_dm_inject_mem_error(
    input longint host_line,
    input int master,
    input int write,
    input int resp
  );

  // Channel side
  import "DPI-C" function void au_dm_init(input int unsigned seed);
  import "DPI-C" function void au_dm_reset();
  import "DPI-C" function int au_dm_knob(
    input string  name,
    input longint value
  );
  import "DPI-C" function void au_dm_tick(input longint cycle);
  import "DPI-C" function void au_dm_m2s_held(input int requests, input int writes);
  import "DPI-C" function int au_dm_m2s_req_pop(
    output int opcode,
    output int snp,
    output int tag,
    output longint line_addr
  );
  import "DPI-C" function int au_dm_m2s_rwd_pop(
    output int opcode,
    output int snp,
    output int tag,
    output longint line_addr,
    output int poison,
    output longint mask,
    output bit [511:0] data
  );
  import "DPI-C" function void au_dm_s2m_ndr(
    input int opcode,
    input int tag
  );
  import "DPI-C" function void au_dm_s2m_drs(
    input int tag,
    input int poison,
    input bit [511:0] data
  );

  // Back-invalidate
  import "DPI-C" function void au_dm_bi_enable(input int on);
  import "DPI-C" function void au_dm_bi_change(input int on);
  import "DPI-C" function int au_dm_bi_caching_unsent();
  import "DPI-C" function void au_dm_s2m_bisnp(
    input int opcode,
    input int tag,
    input longint line_addr
  );
  import "DPI-C" function int au_dm_m2s_birsp_pop(
    output int opcode,
    output int tag
  );
  import "DPI-C" function void au_dm_bi_inject_rsp(
    input longint line_addr,
    input int opcode
  );
  import "DPI-C" function void au_dm_bi_inject_stale(input longint line_addr);
  import "DPI-C" function void au_dm_bi_send_conflict(input longint line_addr);
  import "DPI-C" function void au_dm_bi_hold_writeback(
    input longint line_addr,
    input int hold
  );
  import "DPI-C" function int au_dm_bi_writeback_held(input longint line_addr);
  import "DPI-C" function int au_dm_bi_pending(input longint line_addr);
  import "DPI-C" function int au_dm_bi_open(input longint granule);

  // CPU accesses of the host
  import "DPI-C" function void au_dm_cpu_read(
    input longint line_addr,
    input int snp
  );
  import "DPI-C" function void au_dm_cpu_inv(input longint line_addr);
  import "DPI-C" function void au_dm_cpu_inv_snp(
    input longint line_addr,
    input int snp
  );
  import "DPI-C" function void au_dm_cpu_write(
    input longint line_addr,
    input longint mask
  );
  import "DPI-C" function void au_dm_cpu_store(
    input longint line_addr,
    input longint mask
  );
  import "DPI-C" function void au_dm_cpu_evict(input longint line_addr);
  import "DPI-C" function int au_dm_cpu_read_before_go(
    input longint line_addr,
    input int snp
  );
  import "DPI-C" function void au_dm_cpu_read_now(
    input longint line_addr,
    input int snp
  );
  import "DPI-C" function void au_dm_cpu_write_now(
    input longint line_addr,
    input longint mask
  );
  import "DPI-C" function int au_dm_m2s_unused(
    input int rwd,
    input int opcode,
    input int snp,
    input longint line_addr,
    input longint mask
  );
  import "DPI-C" function void au_dm_cpu_flush();
  import "DPI-C" function int au_dm_cpu_state(input longint line_addr);
  import "DPI-C" function int au_dm_cpu_copies(input longint granule);
  import "DPI-C" function void au_dm_allow_poison(input longint line_addr);

  // Register header constants by name
  import "DPI-C" function longint au_dm_reg_const(input string name);

  // Status
  import "DPI-C" function int au_dm_outstanding();
  import "DPI-C" function int au_dm_line_busy(input longint line_addr);
  import "DPI-C" function longint au_dm_stalled(input longint cycle);
  import "DPI-C" function void au_dm_report_open();
  import "DPI-C" function int au_dm_errors();
  import "DPI-C" function int au_dm_mem_busy();
  import "DPI-C" function longint unsigned au_dm_count(input string name);
  import "DPI-C" function int au_dm_final_check();

  // Snoop types of M2S requests and bias states, as au_cxl_pkg and the model use them
  localparam int DmSnpNone = 0;
  localparam int DmSnpData = 1;
  localparam int DmSnpCur = 2;
  localparam int DmSnpInv = 3;

  localparam int BiasHost = 0;
  localparam int BiasDevice = 1;
  localparam int BiasToHost = 2;
  localparam int BiasToDevice = 3;

  localparam int MasterCache = 0;
  localparam int MasterHost = 1;
  localparam int MasterAny = -1;

endpackage
