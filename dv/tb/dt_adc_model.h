/* ============================================================================
 * dt_adc_model.h : synthesizer and ADC model interface
 * ============================================================================ */
#ifndef DT_ADC_MODEL_H
#define DT_ADC_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Loss-of-signal modes */
#define DT_ADC_SIGNAL     0
#define DT_ADC_VALID_LOW  1
#define DT_ADC_LIGHT_LOST 2

int dt_adc_open(const char *config_path, int p);
int dt_adc_word(int cycle, int synth_freq, uint32_t *data);
void dt_adc_los(int mode, int superframe_word);
double dt_adc_time(void);
int dt_adc_los_mode(void);
double dt_adc_interpolate(int lane, double t);
const char *dt_adc_error(void);
void dt_adc_close(void);

#ifdef __cplusplus
}
#endif

#endif
