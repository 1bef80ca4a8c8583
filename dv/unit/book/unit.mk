UNIT_TESTS += test-book

BOOK_REDUCED_F := dv/unit/book/book_reduced.f
BOOK_FULL_F := dv/unit/book/book_full.f

# directed, random and dense runs at reduced size, one run from a random start state, and
# the full build
.PHONY: test-book
test-book:
	$(call sim_run,$(BOOK_REDUCED_F),tb_book,1,+test=directed)
	$(call sim_run,$(BOOK_REDUCED_F),tb_book,2,+test=random +seed=2 +slots=30000)
	$(call sim_run,$(BOOK_REDUCED_F),tb_book,3,+test=random +seed=3 +slots=30000)
	$(call sim_run,$(BOOK_REDUCED_F),tb_book,4,+test=dense +seed=4 +slots=40000)
	$(call sim_run_random,$(BOOK_REDUCED_F),tb_book,4,vq_book,+test=random +seed=4 +slots=20000)
	$(call sim_run,$(BOOK_FULL_F),tb_book,5,+test=directed)
	$(call sim_run,$(BOOK_FULL_F),tb_book,6,+test=spread +seed=6 +slots=30000)
