Known issues
============

The open issues of the design and its verification are listed below, one
list item each. An item that names a test as ``test:`` followed by the test
name marks that test as an expected failure of ``make test``.
