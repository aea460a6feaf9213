"""Shared setup of the model self-tests."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


class Checker:
    def __init__(self, name):
        self.name = name
        self.failures = 0
        self.checks = 0

    def expect(self, condition, case):
        self.checks += 1
        if not condition:
            self.failures += 1
            print("FAIL %s: %s" % (self.name, case))

    def finish(self):
        if self.checks == 0:
            print("FAIL %s: no checks ran" % self.name)
            sys.exit(1)
        if self.failures:
            sys.exit(1)
        print("PASS %s (%d checks)" % (self.name, self.checks))
