#include <stddef.h>

#include "sv_vpi_user.h"

static int failures;

static PLI_INT32 count_failure(PLI_INT32 reason, p_vpi_time time, vpiHandle assertion,
                               p_vpi_attempt_info info, PLI_BYTE8 *data)
{
    (void)reason;
    (void)time;
    (void)assertion;
    (void)info;
    (void)data;
    failures++;
    return 0;
}

/* every assert and assume of the whole design, or 0 where none can be watched */
int sim_errors_watch(void)
{
    vpiHandle iterator = vpi_iterate(vpiAssertion, NULL);
    vpiHandle assertion;
    int watched = 0;

    if (iterator == NULL)
        return 0;
    while ((assertion = vpi_scan(iterator)) != NULL) {
        /* a cover reports every attempt that does not match as a failure */
        switch (vpi_get(vpiType, assertion)) {
        case vpiAssert:
        case vpiAssume:
        case vpiImmediateAssert:
        case vpiImmediateAssume:
            if (vpi_register_assertion_cb(assertion, cbAssertionFailure, count_failure, NULL))
                watched++;
            break;
        default:
            break;
        }
    }
    return watched;
}

int sim_errors_seen(void)
{
    return failures;
}
