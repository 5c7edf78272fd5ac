/* ============================================================================
 * regs_dump.c : print every svr_regs.h constant as name and value
 * ========================================================================== */

#include <stdio.h>

#include "svr_regs.h"

#define P(name) printf("%s %lu\n", #name, (unsigned long)(name))

int main(void)
{
#include "regs_list.inc"
    return 0;
}
