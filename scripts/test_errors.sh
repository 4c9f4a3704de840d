# Error lines of a test run

# A line that starts with one of these marks a failing run. run_test.sh stops
# a run at the first one, and run_mutants.sh refuses a baseline that prints one.
FIRST_ERROR_PATTERN='^(ERROR|WATCHDOG|TEST FAILED|%Error|%Fatal)'
