#ifndef MKH_REF_H
#define MKH_REF_H

#include <stdint.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* line states, as in the flits */
#define REF_LST_I 0
#define REF_LST_S 1
#define REF_LST_E 2
#define REF_LST_M 3

/* memory error flags of a line */
#define REF_ERR_RD_SLVERR 1
#define REF_ERR_RD_DECERR 2
#define REF_ERR_WR_SLVERR 4
#define REF_ERR_WR_DECERR 8

/* request opcodes, as in the request flit */
#define REF_READ_SHARED 0
#define REF_READ_UNIQUE 1
#define REF_UPGRADE 2
#define REF_WRITE_BACK 3
#define REF_EVICT 4
#define REF_READ_ONCE 5
#define REF_WRITE_PARTIAL 6
#define REF_ATOMIC_ALU 7
#define REF_ATOMIC_CAS 8
#define REF_WRITE_STASH 9

/* snoop types, as in the snoop flit */
#define REF_SNP_NONE (-1)
#define REF_SNP_INV 0
#define REF_SNP_INV_DATA 1
#define REF_SNP_FWD_SHARED 2
#define REF_SNP_FWD_UNIQUE 3
#define REF_SNP_FWD_ONCE 4
#define REF_SNP_STASH 5

/* stash offer of a line, the last one's state */
#define REF_STASH_NONE 0
#define REF_STASH_OFFERED 1
#define REF_STASH_ACCEPTED 2
#define REF_STASH_DECLINED 3

/* how the requester gets its answer */
#define REF_REPLY_MEMORY 0
#define REF_REPLY_FORWARD 1
#define REF_REPLY_COMP 2
#define REF_REPLY_COMP_DBID 3

/* atomic operations and sizes */
#define REF_AMO_SWAP 0
#define REF_AMO_ADD 1
#define REF_AMO_AND 2
#define REF_AMO_OR 3
#define REF_AMO_XOR 4
#define REF_AMO_MIN 5
#define REF_AMO_MAX 6
#define REF_AMO_MINU 7
#define REF_AMO_MAXU 8
#define REF_AMO_SIZE_32 0
#define REF_AMO_SIZE_64 1
#define REF_AMO_SIZE_128 2

/* directory entry kinds */
#define REF_DIR_NONE 0
#define REF_DIR_POINTER 1
#define REF_DIR_COUNTED 2
#define REF_DIR_COARSE 3
#define REF_DIR_OWNER 4
#define REF_DIR_HOME 5
#define REF_DIR_STASH 6
#define REF_DIR_EITHER 7 /* counted or coarse, from ref_dir_kind */

/* directory passes without a request of their own */
#define REF_OP_VICTIM 16
#define REF_OP_STASH_ACCEPT 17
#define REF_OP_STASH_DECLINE 18
#define REF_OP_FIXUP 19

/* replies seen for a lookup */
#define REF_SEEN_ERROR 1 /* CompData with STS_DATA_ERR, a removal pass follows */
#define REF_SEEN_MEMORY_E 2
#define REF_SEEN_MEMORY_S 4
#define REF_SEEN_UPGRADE_COMP 8
#define REF_SEEN_UPGRADE_DATA 16
#define REF_SEEN_DBID 32 /* CompDBIDResp to a WriteBack */

/* SET-UP */
void ref_init(int num_ca, int num_ptrs, int seed);
void ref_set_verbose(int level);

/* MEMORY IMAGE AND VALUES */
void ref_mem_initial(long long line, svBitVecVal *data);
void ref_latest(long long line, svBitVecVal *data);
int ref_store(long long line, int agent, const svBitVecVal *mask, const svBitVecVal *data);
void ref_wp_request(long long line, int agent, int txn, const svBitVecVal *mask, const svBitVecVal *data);
int ref_wp_comp(long long line, int agent, int txn, long long cycle);
int ref_wp_commit(long long line, int agent, int txn);
void ref_wp_drop(long long line, int agent, int txn);
void ref_wp_taken(long long line, int agent, int txn, long long cycle);
long long ref_once_start(long long line);
int ref_check_read(long long line, int agent, long long issued, const svBitVecVal *data);
int ref_check_once(long long line, int agent, long long start, const svBitVecVal *data);
int ref_check_copy(long long line, int agent, const svBitVecVal *data);
int ref_check_memory(long long line, const svBitVecVal *data);
int ref_pending_writes(long long line);

/* HOLDERS */
/* 1 when single writer or multiple readers breaks, 2 for an agent that is no caching agent */
int ref_holder(long long line, int agent, int state);
void ref_evicting(long long line, int agent);
/* -1 for an agent that is no caching agent */
int ref_holder_state(long long line, int agent);
int ref_holder_count(long long line);
int ref_counted(long long line);
void ref_drop_all_holders(void);
void ref_resync(long long line, const svBitVecVal *data);
void ref_dir_listed(long long line, int listed);

/* STASHING */
int ref_stash_offer(long long line, int target);
int ref_check_stash(long long line, int target, int writer, int txn, const svBitVecVal *data);
int ref_stash_decline(long long line, int target);
int ref_stash_state(long long line, int *target);

/* MEMORY ERRORS */
void ref_set_error(long long line, int flags);
int ref_error(long long line);
void ref_mark_lost(long long line);
int ref_lost(long long line);

/* LINE LIST */
int ref_line_count(void);
long long ref_line_at(int index);

/* DIRECTORY OUTCOME */
void ref_predict(long long line, int agent, int op, int *grant, int *snoop, int *snoop_count,
                 int *reply);

/* ATOMICS */
int ref_amo_compute(int op, int size, int is_cas, const svBitVecVal *old, const svBitVecVal *operand,
                    const svBitVecVal *compare, svBitVecVal *result);
int ref_atomic(long long line, int offset, int op, int size, int is_cas, const svBitVecVal *operand,
               const svBitVecVal *compare, svBitVecVal *old);
int ref_atomic_check(long long line, int offset, int op, int size, int is_cas, const svBitVecVal *operand,
                     const svBitVecVal *compare, const svBitVecVal *seen, long long issued);
int ref_home_owned(long long line);
void ref_set_home_owned(long long line, int owned);
int ref_selftest(void);

/* DIRECTORY ENTRIES */
void ref_dir_setup(int shift);
void ref_dir_reset(void);
void ref_dir_mode_reset(void);
void ref_dir_mode_write(int mode, long long setup, long long ready);
void ref_dir_evict_sent(long long line, int agent, long long stamp);
void ref_dir_evict_comp(long long line, int agent, long long stamp);
int ref_dir_commit(long long line, int op, int agent, long long sent, long long answer, long long next_low, int seen,
                   int forward, const svBitVecVal *snooped, int inv_snoops, int data_snoops);
int ref_dir_kind(long long line, int *count, int *groups);
long long ref_dir_stat(int which);

#ifdef __cplusplus
}
#endif

#endif
