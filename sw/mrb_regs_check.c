#include "mrb_regs.h"
_Static_assert(sizeof(struct mrb_job_desc) == 128, "job descriptor size");
_Static_assert(sizeof(struct mrb_cpl_record) == 64, "record size");
_Static_assert(MRB_Q_CPL_PRODUCER > MRB_Q_CPL_BASE_HI && MRB_Q_CPL_CONSUMER < MRB_Q_STRIDE,
               "completion ring registers inside the queue block");
_Static_assert(MRB_Q_STATUS > MRB_Q_CPL_CONSUMER && MRB_Q_STATUS < MRB_Q_STRIDE,
               "queue status inside the queue block");
_Static_assert(MRB_QUEUE(1) - MRB_QUEUE(0) == MRB_Q_STRIDE, "queue stride");
_Static_assert(MRB_HW_CONFIG_PORTS(0x02000000u) == 2u, "hardware configuration fields");
int main(void) { return 0; }
