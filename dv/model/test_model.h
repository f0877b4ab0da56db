#ifndef TEST_MODEL_H
#define TEST_MODEL_H

#include <stdint.h>

extern int test_failures;
extern int test_checks;

void test_check(int condition, const char *what);
uint64_t test_random(void);
int64_t test_random_bits(int bits);

uint32_t crc_reference(const uint8_t *data, unsigned length);
void test_arith(void);
void test_block(void);
void test_cases(const char *directory);

#endif
