#include "mrb_regs.h"
_Static_assert(sizeof(struct mrb_job_desc) == 128, "job descriptor size");
_Static_assert(sizeof(struct mrb_cpl_record) == 64, "record size");
int main(void) { return 0; }
