# Floating-point model of the demodulation chain

UNIT_TESTS += pymodel

PYMODEL_WORKERS ?= 4

.PHONY: test-pymodel

test-pymodel:
	@mkdir -p $(BUILD)/pymodel
	@$(PYTHON) $(ROOT)/dv/pymodel/test_pymodel.py --build $(BUILD)/pymodel --workers $(PYMODEL_WORKERS)
