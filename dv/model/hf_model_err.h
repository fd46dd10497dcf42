/* Error manager reference model */

#ifndef HF_MODEL_ERR_H
#define HF_MODEL_ERR_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* What a read of a line reports to the error manager */
#define HF_READ_CLEAN 0
#define HF_READ_CORRECTED 1
#define HF_READ_POISON 2
#define HF_READ_UNCORR 3
#define HF_READ_AXI_ERR 4

/* Reads that report to the error manager: a patrol or sparing read is a background read, and
   a demand scrub re-reads a line whose host read has reported already */
#define HF_SRC_HOST 0
#define HF_SRC_MERGE 1
#define HF_SRC_BACKGROUND 2
#define HF_SRC_DEMAND 3

/* Sparing state of a rank as the model follows it */
#define HF_SPARE_NONE 0
#define HF_SPARE_WAITING 1
#define HF_SPARE_FINISHED 2
#define HF_SPARE_STOPPED 3
#define HF_RANK_LINE_MASK 0x3fffffffu

/* Hooks of the request model; host -1 is a scrub or sparing read */
void hf_err_reset(void);
int hf_err_erased_device(int subch, uint32_t line);
void hf_err_access(int host, int subch, uint32_t line, int source);
void hf_err_record(int host, int subch, uint32_t line, int how, const int count[10],
                   int failed_only, int source);
void hf_err_write_error(int host, int subch);
int hf_err_firewall(int host, int subch, uint32_t line, int write);

/* Whether a model event must be in the queue: a violation that timed out in the ingress queue
   is withdrawn, and one that timed out after it left may or may not have been logged */
#define HF_EV_REQUIRED 0
#define HF_EV_OPTIONAL 1
#define HF_EV_WITHDRAWN 2
#define HF_FW_IN_INGRESS 0
#define HF_FW_UNKNOWN 1
#define HF_FW_CHECKED 2
void hf_err_firewall_timeout(int index, int reached);

/* Record a read of the line gives with device faults and stored errors, -1 when unknown */
int hf_model_read_record(int subch, uint32_t line, int dev_count[10], int *failed_only);
void hf_model_demand_due(int subch, uint32_t line);

/* Scrubber and sparing engine: build, settings, placements and the end of a sparing run */
void hf_err_set_features(int scrubber, int sparing);
int hf_err_scrub_present(void);
void hf_err_set_spare(int enable, int limit);
int hf_err_layouts(int subch, uint32_t line);
void hf_err_spare_error(int subch, int rank, uint32_t line);
void hf_err_spare_stop(int subch, int rank);
void hf_err_spare_restart(int subch, int rank);
int hf_err_spare_state(int subch, int rank);
int hf_err_spare_done_limit(int subch, int rank);
void hf_err_set_spare_retry(int retries);
int hf_err_spare_retry(void);
void hf_err_spare_finish(int subch, int rank);
int hf_err_spare_mark(int subch, int rank);
int hf_err_spare_limit(void);

/* Settings and register words for the testbench */
void hf_err_set_threshold(int value);
int hf_err_threshold(void);
int hf_err_dev_corr(int dev);
int hf_err_dev_uncorr(int dev);
int hf_err_rank_state(int subch, int rank);
int hf_err_rank_sparing(int subch, int rank);
int hf_err_lines(int subch, int uncorr);
int hf_err_poison_count(void);
int hf_err_poison_line(int i);
int hf_err_poison_info(int i);
int hf_err_event_count(void);
int hf_err_event(int i, int *head0);
int hf_err_event_state(int i);

#ifdef __cplusplus
}
#endif

#endif
