#include <stdio.h>

#include "test_model.h"

int main(int argc, char **argv)
{
    if (argc != 2) {
        fprintf(stderr, "usage: test_model CASES_DIRECTORY\n");
        return 2;
    }
    test_arith();
    printf("arithmetic: %d checks, %d failures\n", test_checks, test_failures);
    test_block();
    test_cases(argv[1]);
    printf("%d passed, %d failed\n", test_checks - test_failures, test_failures);
    return test_failures ? 1 : 0;
}
