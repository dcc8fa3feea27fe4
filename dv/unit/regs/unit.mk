# =============================================================================
# unit.mk : register header against the interface datasheet
# =============================================================================

REGS_DOC    := doc/interface.rst
REGS_HEADER := sw/vz_regs.h

.PHONY: test-regs

test-regs:
	@$(PYTHON) dv/unit/regs/test_check_regs.py $(REGS_DOC) $(REGS_HEADER)
	@$(PYTHON) dv/unit/regs/check_regs.py $(REGS_DOC) $(REGS_HEADER)
