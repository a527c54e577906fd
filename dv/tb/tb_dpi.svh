// REFERENCE MODEL
import "DPI-C" function void ref_init(input int num_ca, input int num_ptrs, input int seed);
import "DPI-C" function void ref_set_verbose(input int level);
import "DPI-C" function void ref_mem_initial(input longint line, output bit [511:0] data);
import "DPI-C" function void ref_latest(input longint line, output bit [511:0] data);
import "DPI-C" function int ref_store(input longint line, input int agent, input bit [63:0] mask,
                                     input bit [511:0] data);
import "DPI-C" function void ref_wp_request(input longint line, input int agent, input int txn,
                                            input bit [63:0] mask, input bit [511:0] data);
import "DPI-C" function int ref_wp_comp(input longint line, input int agent, input int txn, input longint cycle);
import "DPI-C" function int ref_wp_commit(input longint line, input int agent, input int txn);
import "DPI-C" function void ref_wp_drop(input longint line, input int agent, input int txn);
import "DPI-C" function void ref_wp_taken(input longint line, input int agent, input int txn, input longint cycle);
import "DPI-C" function int ref_pending_writes(input longint line);
import "DPI-C" function longint ref_once_start(input longint line);
import "DPI-C" function int ref_check_read(input longint line, input int agent, input longint issued,
                                           input bit [511:0] data);
import "DPI-C" function int ref_check_once(input longint line, input int agent, input longint start,
                                           input bit [511:0] data);
import "DPI-C" function int ref_check_copy(input longint line, input int agent, input bit [511:0] data);
import "DPI-C" function int ref_check_memory(input longint line, input bit [511:0] data);
import "DPI-C" function int ref_holder(input longint line, input int agent, input int state);
import "DPI-C" function void ref_evicting(input longint line, input int agent);
import "DPI-C" function int ref_holder_state(input longint line, input int agent);
import "DPI-C" function int ref_holder_count(input longint line);
import "DPI-C" function int ref_counted(input longint line);
import "DPI-C" function void ref_drop_all_holders();
import "DPI-C" function void ref_resync(input longint line, input bit [511:0] data);
import "DPI-C" function void ref_dir_listed(input longint line, input int listed);
import "DPI-C" function int ref_stash_offer(input longint line, input int target);
import "DPI-C" function int ref_check_stash(input longint line, input int target, input int writer, input int txn,
                                           input bit [511:0] data);
import "DPI-C" function int ref_stash_decline(input longint line, input int target);
import "DPI-C" function int ref_stash_state(input longint line, output int target);
import "DPI-C" function void ref_set_error(input longint line, input int flags);
import "DPI-C" function int ref_error(input longint line);
import "DPI-C" function void ref_mark_lost(input longint line);
import "DPI-C" function int ref_lost(input longint line);
import "DPI-C" function int ref_line_count();
import "DPI-C" function longint ref_line_at(input int index);
import "DPI-C" function void ref_predict(input longint line, input int agent, input int op, output int grant,
                                         output int snoop, output int snoop_count, output int reply);
import "DPI-C" function int ref_amo_compute(input int op, input int size, input int is_cas,
                                            input bit [127:0] old, input bit [127:0] operand,
                                            input bit [127:0] compare, output bit [127:0] result);
import "DPI-C" function int ref_atomic(input longint line, input int offset, input int op, input int size,
                                      input int is_cas, input bit [127:0] operand, input bit [127:0] compare,
                                      output bit [127:0] old);
import "DPI-C" function int ref_atomic_check(input longint line, input int offset, input int op, input int size,
                                            input int is_cas, input bit [127:0] operand, input bit [127:0] compare,
                                            input bit [127:0] seen, input longint issued);
import "DPI-C" function int ref_home_owned(input longint line);
import "DPI-C" function void ref_set_home_owned(input longint line, input int owned);
import "DPI-C" function int ref_selftest();
import "DPI-C" function void ref_dir_setup(input int shift);
import "DPI-C" function void ref_dir_reset();
import "DPI-C" function void ref_dir_mode_reset();
import "DPI-C" function void ref_dir_mode_write(input int mode, input longint setup, input longint ready);
import "DPI-C" function void ref_dir_evict_sent(input longint line, input int agent, input longint stamp);
import "DPI-C" function void ref_dir_evict_comp(input longint line, input int agent, input longint stamp);
import "DPI-C" function int ref_dir_commit(input longint line, input int op, input int agent, input longint sent,
                                          input longint answer, input longint next_low, input int seen, input int forward,
                                          input bit [255:0] snooped, input int inv_snoops, input int data_snoops);
import "DPI-C" function int ref_dir_kind(input longint line, output int count, output int groups);
import "DPI-C" function longint ref_dir_stat(input int which);

// reply kinds of ref_predict
localparam int REPLY_MEMORY = 0;
localparam int REPLY_FORWARD = 1;
localparam int REPLY_COMP = 2;
localparam int REPLY_COMP_DBID = 3;

// stash states of ref_stash_state
localparam int REF_STASH_NONE = 0;
localparam int REF_STASH_OFFERED = 1;
localparam int REF_STASH_ACCEPTED = 2;
localparam int REF_STASH_DECLINED = 3;

// memory error flags of a line
localparam int REF_ERR_RD_SLVERR = 1;
localparam int REF_ERR_RD_DECERR = 2;
localparam int REF_ERR_WR_SLVERR = 4;
localparam int REF_ERR_WR_DECERR = 8;
