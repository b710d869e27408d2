# upconverter constant tables: regenerate, compare with the committed files and measure the targets

.PHONY: duc-tables duc-tables-check

duc-tables:
	$(PYTHON) dv/scripts/gen_duc_tables.py

duc-tables-check:
	$(PYTHON) dv/scripts/gen_duc_tables.py --check $(if $(RESULT_FILE),--result-file $(RESULT_FILE))
