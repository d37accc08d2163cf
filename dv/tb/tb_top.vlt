`verilator_config

// Compile every task of tb_top, the tests among them, as a function of its
// own. Inlined, they made one C++ function of 17 MB out of the initial block
// that took gcc over a quarter of an hour. In Verilator 5.052 the "inline"
// command with -task is what marks a task not to be inlined, and the
// "no_inline" form is refused as unsupported.
inline -module "tb_top" -task "*"

// A task that is not inlined reads and writes the module's variables, and
// such a task is reported as IMPURE. The tasks run only in the process of
// the initial block (see the testbench document for what was checked).
lint_off -rule IMPURE
