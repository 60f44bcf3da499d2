# Test base with failure reporting

from pyuvm import uvm_test

LOGGED_FAILURES = 40


class CheckedTest(uvm_test):
    """Collects the failures of a scenario and fails the test in its check phase."""

    def build_phase(self):
        self.failures = []

    def check_phase(self):
        assert not self.failures, f"{len(self.failures)} failures, first: {self.failures[0]}"

    def progress(self, message):
        self.logger.info(message)

    def fail(self, message):
        if len(self.failures) < LOGGED_FAILURES:
            self.logger.error(message)
        self.failures.append(message)

    def expect(self, condition, message):
        if not condition:
            self.fail(message)
        return condition
