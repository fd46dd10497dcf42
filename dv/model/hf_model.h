/* Top-level reference model */

#ifndef HF_MODEL_H
#define HF_MODEL_H

#include <stdint.h>

#include "svdpi.h"

/* Corrector switch; +corrector=N on the command line overrides it */
#define HF_MODEL_CORRECTOR_DEFAULT 1

/* Status and kind codes of the host port */
#define HF_MODEL_ST_OK 0
#define HF_MODEL_ST_DECODE_ERR 1
#define HF_MODEL_ST_PERM_ERR 2
#define HF_MODEL_ST_TIMEOUT 3
#define HF_MODEL_ST_MEM_ERR 4

#define HF_MODEL_OP_RD 0
#define HF_MODEL_OP_WR 1
#define HF_MODEL_OP_WR_PTL 2

/* Fields of the word returned by hf_model_request */
#define HF_EXP_STATUS_MASK 0x7
#define HF_EXP_KIND (1 << 3)
#define HF_EXP_POISON (1 << 4)
#define HF_EXP_DATA (1 << 5)
#define HF_EXP_POISON_OK (1 << 6)
#define HF_EXP_UNKNOWN (1 << 7)
#define HF_EXP_CORRECTED (1 << 8)
#define HF_EXP_MISCORRECT (1 << 9)
#define HF_EXP_VERSIONS (1 << 10)
#define HF_EXP_RACE (1 << 11)

/* Extent commands and their outcome */
#define HF_MODEL_EXT_ADD 0
#define HF_MODEL_EXT_SHARE 1
#define HF_MODEL_EXT_RELEASE 2
#define HF_MODEL_EXT_OK 0
#define HF_MODEL_EXT_REFUSED 1
#define HF_MODEL_EXT_BUSY 2

/* Inline encryption: key commands, the reasons of their end and those of refused extent
   commands, and the event kinds the model predicts */
#define HF_MODEL_KEY_IDS 64
#define HF_MODEL_KEY_LOAD 0
#define HF_MODEL_KEY_ERASE 1
#define HF_MODEL_KEY_WHY_DONE 0
#define HF_MODEL_KEY_WHY_ZERO 1
#define HF_MODEL_KEY_WHY_IN_USE 2
#define HF_MODEL_KEY_WHY_BUSY 3
#define HF_MODEL_KEY_WHY_OWNER 4
#define HF_MODEL_EXT_WHY_STATE 0
#define HF_MODEL_EXT_WHY_KEY_INVALID 1
#define HF_MODEL_EXT_WHY_KEY_OWNER 2
#define HF_MODEL_EV_EXT_ERR 10
#define HF_MODEL_EV_KEY_CMD 14

/* Counters read with hf_model_stat */
#define HF_STAT_READS 0
#define HF_STAT_CLEAN 1
#define HF_STAT_CORRECTED 2
#define HF_STAT_POISON 3
#define HF_STAT_UNCORR 4
#define HF_STAT_AXI_ERR 5
#define HF_STAT_MISCORRECT 6
#define HF_STAT_UNKNOWN 7
#define HF_STAT_WRITES 8
#define HF_STAT_PARTIAL 9
#define HF_STAT_DECODE_ERR 10
#define HF_STAT_PERM_ERR 11
#define HF_STAT_MEM_ERR 12
#define HF_STAT_COUNT 13

/* Device fault modes */
#define HF_FAULT_XOR 0
#define HF_FAULT_STUCK 1
#define HF_FAULT_GARBAGE 2

/* Per-subchannel counters read with hf_model_subch_stat */
#define HF_SUBCH_CORRECTED 0
#define HF_SUBCH_UNCORR 1
#define HF_SUBCH_AXI_ERR 2
#define HF_SUBCH_UNKNOWN 3
#define HF_SUBCH_STAT_COUNT 4

/* Background traffic followed per subchannel, read with hf_model_follow_stat */
#define HF_FOLLOW_DEMAND_RECORDS 0
#define HF_FOLLOW_DEMAND_SCRUBS 1
#define HF_FOLLOW_PATROL_SCRUBS 2
#define HF_FOLLOW_SCRUB_READS 3
#define HF_FOLLOW_SCRUB_WRITES 4
#define HF_FOLLOW_STRAY 5
#define HF_FOLLOW_LATE 6
#define HF_FOLLOW_SPARE_WRITES 7
#define HF_FOLLOW_HOST_READS 8
#define HF_FOLLOW_DUE 9
#define HF_FOLLOW_COUNT 10

#define HF_AXI_RESP_OKAY 0
#define HF_AXI_RESP_SLVERR 2

/* Scrub and sparing sequences use the top RdCtxRsv read and WrCtxRsv write contexts */
#define HF_MODEL_BG_ARID_FIRST 120
#define HF_MODEL_BG_AWID_FIRST 56

#ifdef __cplusplus
extern "C" {
#endif

/* Setup */
void hf_model_init(int num_hosts, int num_subch, int corrector);
int hf_model_corrector(void);

/* Host requests */
int hf_model_request(int host, int opcode, long long addr, long long mask, int poison,
                     const svBitVecVal *data, int *subch, long long *line, svBitVecVal *exp_data);
void hf_model_line_lost(int subch, long long line);
void hf_model_write_timeout(int host, int subch, long long line, long long seq);
long long hf_model_last_seq(void);
int hf_model_last_firewall(void);
long long hf_model_reads_over_background(void);
void hf_model_firewall_timeout(int index, int reached);
void hf_model_write_done(int subch, long long line, long long seq);
void hf_model_host_lost(int host);
void hf_model_withdraw(int opcode, int subch, long long line, long long seq, int undo);
void hf_model_host_retired(int host);
int hf_model_read_check(long long seq, const svBitVecVal *data, int poison);
int hf_model_versions(int subch, long long line);
int hf_model_decode(int host, long long addr, int *subch, long long *line);

/* Extent ownership */
int hf_model_ext_cmd(int op, int ext, int owner, int share);
void hf_model_ext_settled(int ext, int timed_out);
int hf_model_ext_state(int ext);
int hf_model_last_undo(void);
void hf_model_undo(int id);

/* Inline encryption: build setting, key commands, key registers and extent key IDs */
void hf_model_set_encrypt(int enable);
void hf_model_set_build(int build);
int hf_model_encrypt(void);
int hf_model_ext_cmd_key(int op, int ext, int owner, int share, int key_id);
int hf_model_ext_event(int *head0);
int hf_model_ext_reasons(void);
int hf_model_ext_key(int ext);
int hf_model_key_cmd(int op, int key_id, int owner, const svBitVecVal *k1, const svBitVecVal *k2,
                     int blocked);
void hf_model_key_settled(void);
int hf_model_key_event(int *head0);
int hf_model_key_reasons(void);
int hf_model_key_status(void);
int hf_model_key_info(int key_id);
int hf_model_line_word(int subch, long long line, svBitVecVal *data, svBitVecVal *user);

/* Memory as seen on the subchannel ports */
int hf_mem_read(int subch, long long line, int id, svBitVecVal *data, svBitVecVal *user);
int hf_mem_write(int subch, long long line, int id, const svBitVecVal *data,
                 const svBitVecVal *user);
void hf_model_read_moved(long long seq, int subch, long long line, int ok, int new_subch,
                         long long new_line, int new_ok);

/* Decoder map changed by a register commit, and the default map after reset */
void hf_model_set_window(int host, int index, int valid, long long base, long long size,
                         int ways_log2, int gran_4k, int first_subch, int local_base);
void hf_model_default_map(void);

/* Outcome of a request under the current map, with no effect on the model */
int hf_model_peek(int host, int opcode, long long addr, int *subch, long long *line,
                  svBitVecVal *exp_data);

/* Error injection by the register block into the encoded line of matching writes */
void hf_model_set_inject(int enable, int once, int subch, int rank, int device, long long pattern);
int hf_model_inject_fired(void);

/* Device faults and AXI error responses of the memory */
void hf_model_set_fault(int subch, int rank, int device, int mode, long long pattern);
void hf_model_clear_faults(void);
void hf_model_set_resp_err(int subch, long long line, int rresp, int bresp);

/* Scrubber and sparing engine, followed through the writes seen on the subchannel ports */
void hf_model_features(int scrubber, int sparing);
void hf_model_set_patrol(int enable);
void hf_model_set_spare(int enable, int limit);
void hf_model_corrupt(int subch, long long line, int device, long long pattern);
void hf_model_set_write_err_once(int subch, long long line);
void hf_model_set_background_write_err(int subch, long long line, int enable);
void hf_model_set_write_err_after(int subch, long long line, int skip, int count);
int hf_model_write_err_fired(int subch, long long line);
int hf_model_spare_finish(int subch, int rank);
int hf_model_line_spared(int subch, long long line);
int hf_model_spare_window(int subch, int rank, int window, int *mark);
long long hf_model_spare_stopped(int subch, int rank);
long long hf_model_spare_given_up(int subch, int rank);
void hf_model_spare_restart(int subch, int rank);
int hf_model_check_lines(int subch, long long first, int count, int *checked);
void hf_model_port_reset(int subch);
int hf_model_follow_settle(void);
int hf_model_follow_errors(void);
int hf_model_follow_stat(int subch, int which);

/* End-of-test checks and counters */
int hf_model_check_memory(int *checked);
int hf_model_stat(int which);
int hf_model_subch_stat(int subch, int which);
void hf_model_finish(int status);

#ifdef __cplusplus
}
#endif

#endif
