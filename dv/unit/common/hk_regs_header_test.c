#include <stdio.h>

#include "hk_tdec_regs.h"

static int checks;
static int failures;

static void check(const char *name, unsigned long long actual, unsigned long long expected)
{
    checks++;
    if (actual != expected) {
        failures++;
        printf("FAIL %s is 0x%llx, the specification gives 0x%llx\n", name, actual, expected);
    }
}

#define CHECK(name, value) check(#name, (unsigned long long)(name), (unsigned long long)(value))

int main(void)
{
#include "hk_spec_values.inc"

    if (checks == 0 || failures != 0) {
        printf("FAIL register header: %d of %d checks failed\n", failures, checks);
        return 1;
    }
    printf("PASS register header: %d checks\n", checks);
    return 0;
}
