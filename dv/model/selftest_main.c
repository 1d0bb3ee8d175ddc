#include "pcs_model.h"

int main(void) { return pcs_model_selftest() != 0; }
