UNIT_TESTS += test-regs

REGS_BUILD = $(BUILD)/regs
REGS_CFLAGS := -std=c99 -Wall -Wextra -pedantic -Werror -O1

# the register header compiled into a program that prints every value it
# defines, compared with the testbench's register map and the specification
.PHONY: test-regs
test-regs:
	@mkdir -p $(REGS_BUILD)
	gcc $(REGS_CFLAGS) -I sw -o $(REGS_BUILD)/dump_regs dv/unit/regs/dump_regs.c
	$(REGS_BUILD)/dump_regs > $(REGS_BUILD)/regs.txt
	python3 -B dv/unit/regs/check_regs.py sw/vq_regs.h $(REGS_BUILD)/regs.txt
