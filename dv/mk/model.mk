# Murphi models under Rumur, run outside CI

.PHONY: model
model:
	dv/murphi/run.sh $(BUILD)/murphi
