`verilator_config

// specify blocks only occur in the PDK models and carry no function
lint_off -rule SPECIFYIGN

// PDK models are libraries, so their own style is not ours to fix
lint_off -file "*/libs.ref/*" -match "*"
