#include <stdlib.h>

#include "sv_vpi_user.h"

static vpiHandle *watched;
static int watched_count;

/* every assert and assume of the whole design, or 0 where none can be watched */
int sim_errors_watch(void)
{
    vpiHandle iterator = vpi_iterate(vpiAssertion, NULL);
    vpiHandle assertion;
    int capacity = 0;

    if (iterator == NULL)
        return 0;
    while ((assertion = vpi_scan(iterator)) != NULL) {
        /* a cover reports every attempt that does not match as a failure */
        switch (vpi_get(vpiType, assertion)) {
        case vpiAssert:
        case vpiAssume:
        case vpiImmediateAssert:
        case vpiImmediateAssume:
            break;
        default:
            continue;
        }
        if (vpi_get(vpiAssertFailureCovered, assertion) < 0)
            continue;
        if (watched_count == capacity) {
            capacity = capacity ? 2 * capacity : 256;
            watched = realloc(watched, capacity * sizeof *watched);
            if (watched == NULL)
                return 0;
        }
        watched[watched_count++] = assertion;
    }
    return watched_count;
}

/* The failure counts are read when asked for. A failure callback on every
   assertion made the simulator ten times slower. */
int sim_errors_seen(void)
{
    int failures = 0;

    for (int i = 0; i < watched_count; i++)
        failures += vpi_get(vpiAssertFailureCovered, watched[i]);
    return failures;
}
