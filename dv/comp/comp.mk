# =============================================================================
# comp.mk : scan compression table checks
# =============================================================================

.PHONY: comp-tables

comp-tables:
	@$(PYTHON) dv/comp/gen_comp_tables.py
