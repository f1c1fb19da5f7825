/* =============================================================================
 * cpd_tb_env.c : environment lookup for the testbench
 * ============================================================================= */

#include <stdlib.h>

#ifdef __cplusplus
extern "C"
#endif
const char *cpd_tb_getenv(const char *name)
{
    const char *value = getenv(name);
    return value ? value : "";
}
