# The model's checks and self-tests are assert statements, which python3 -O and PYTHONOPTIMIZE
# remove. The package refuses to load without them rather than pass on checks that never ran.
if not __debug__:
    raise SystemExit("dv.model: assertions are disabled (python3 -O or PYTHONOPTIMIZE), and the "
                     "model's checks and self-tests rely on them")
