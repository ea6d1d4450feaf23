`verilator_config
// The shared files under rtl/common are linted by the lint target, so this
// test reports warnings of its own files only.
lint_off -file "*rtl/common/*"
