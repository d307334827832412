# =============================================================================
# mutants.mk : planted-bug runs
# =============================================================================

mutants-draw:
	python3 dv/mutants/mutate.py draw

mutants-ci:
	python3 dv/mutants/mutate.py run --jobs 4

.PHONY: mutants-draw mutants-ci
