#include <string.h>

#include "tsh_model_motion.h"

/* the correlation path is not modelled yet, so no window has a valid peak */
void tsh_model_window_peaks(const tsh_context_t *ctx, int wx, int wy, tsh_window_peaks_t *peaks)
{
  (void)ctx;
  (void)wx;
  (void)wy;
  memset(peaks, 0, sizeof(*peaks));
}
