/* Error manager reference model */

#ifndef HF_MODEL_ERR_H
#define HF_MODEL_ERR_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Hooks of the request model */
void hf_err_reset(void);
int hf_err_erased_device(int subch, uint32_t line);
void hf_err_access(int host, int subch, uint32_t line);
void hf_err_write_error(int host, int subch);
void hf_err_firewall(int host, int subch, uint32_t line, int write);

/* Word a read of the line returns with device faults: 0, 1 for an AXI read error, -1 unknown */
int hf_model_read_word(int subch, uint32_t line, uint8_t rx[80]);

/* Settings and register words for the testbench */
void hf_err_set_threshold(int value);
int hf_err_dev_corr(int dev);
int hf_err_dev_uncorr(int dev);
int hf_err_rank_state(int subch, int rank);
int hf_err_lines(int subch, int uncorr);
int hf_err_poison_count(void);
int hf_err_poison_line(int i);
int hf_err_poison_info(int i);
int hf_err_event_count(void);
int hf_err_event(int i, int *head0);

#ifdef __cplusplus
}
#endif

#endif
